// Proof wrapper of the pop, count and return trees beside the fabric: each request at its own wrapper once, at the fixed latency.
module cmb_fabric_tree_fv
  import cmb_pkg::*;
#(
`ifdef FORMAL
    parameter int unsigned STIM_W = 64 + WRAP_WORD_IDX_W + 1
`else
    parameter int unsigned STIM_W = 64
`endif
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       4:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned CNT_LAT = count_lat(NUM_INST);
  localparam int unsigned CNT_WAIT = CNT_LAT - FABRIC_LAT;  // wrapper to the count root
  localparam int unsigned REQ_W = $bits(cnt_req_t);
  localparam int unsigned WORD_W = 4;  // OR tree payload, enough to tell drivers apart
  localparam int unsigned IDX_W = 4;

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets and
  // sparse pops. Every input sequence stays reachable for the proof. Two
  // drivers of the OR tree are picked freely in every cycle, and each wrapper
  // answers a word read with a 32-bit value made of a free base, the word
  // index and its own index. The proof's stimulus also carries the word index
  // and the content-lost clear, and the bench mixes them from its 64 bits.
  logic                    rst_n;
  logic     [NUM_INST-1:0] pop;
  logic     [NUM_INST-1:0] send;
  cnt_req_t                cnt_req;
  logic     [   IDX_W-1:0] driver_a;
  logic     [  WORD_W-1:0] word_a;
  logic                    drive_a;
  logic     [   IDX_W-1:0] driver_b;
  logic     [  WORD_W-1:0] word_b;
  logic                    drive_b;
  logic     [         3:0] count_base;

  assign rst_n         = |i_stim[5:0];
  assign pop           = i_stim[6+:NUM_INST] & i_stim[15+:NUM_INST];
  assign send          = i_stim[24+:NUM_INST] & pop;
  assign cnt_req.valid = i_stim[33];
  assign cnt_req.clear = i_stim[34] & i_stim[35];
  assign cnt_req.inst  = i_stim[36+:INST_W];
  assign driver_a      = i_stim[41+:IDX_W];
  assign word_a        = i_stim[45+:WORD_W];
  assign drive_a       = i_stim[49];
  assign driver_b      = i_stim[50+:IDX_W];
  assign word_b        = i_stim[54+:WORD_W];
  assign drive_b       = i_stim[58] & i_stim[59];
  assign count_base    = i_stim[60+:4];

`ifdef FORMAL
  assign cnt_req.word       = i_stim[64+:WRAP_WORD_IDX_W];
  assign cnt_req.lost_clear = i_stim[64+WRAP_WORD_IDX_W];
`else
  assign cnt_req.word       = i_stim[60+:WRAP_WORD_IDX_W] ^ i_stim[45+:WRAP_WORD_IDX_W];
  assign cnt_req.lost_clear = i_stim[35] ^ i_stim[49];
`endif

  // POP FAN-OUT
  logic [NUM_INST-1:0][1:0] pop_pair;
  logic [NUM_INST-1:0][1:0] leaf_pop;

  for (genvar i = 0; i < NUM_INST; i++) begin : g_pair
    assign pop_pair[i] = {send[i], pop[i]};
  end

  cmb_fanout_tree #(
      .WIDTH    (2),
      .N        (NUM_INST),
      .BROADCAST(1'b0),
      .LEVELS   (FABRIC_LAT)
  ) u_pop_fanout (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_data (pop_pair),
      .o_data (leaf_pop)
  );

  // COUNT FAN-OUT, WRAPPER ANSWERS AND COUNT TREE
  // A wrapper answers from a register: its word when addressed, else 0. It
  // clears its content-lost bit when addressed with lost_clear.
  cnt_req_t [   NUM_INST-1:0]                  leaf_req;
  logic     [   NUM_INST-1:0][WRAP_WORD_W-1:0] answer_r;
  logic     [WRAP_WORD_W-1:0]                  cnt_root;
  logic     [   NUM_INST-1:0]                  leaf_lost_clear;

  function automatic logic [WRAP_WORD_W-1:0] answer_of(input logic [3:0] base,
                                                       input logic [WRAP_WORD_IDX_W-1:0] word,
                                                       input logic [INST_W-1:0] inst);
    return WRAP_WORD_W'({{3{base, word}}, 8'(inst)});
  endfunction

  // Wrappers that a request tells to clear their content-lost bit
  function automatic logic [NUM_INST-1:0] lost_clear_of(input cnt_req_t req);
    logic [NUM_INST-1:0] clear;
    clear = '0;
    for (int i = 0; i < NUM_INST; i++) begin
      clear[i] = req.valid && req.lost_clear && (32'(req.inst) == i);
    end
    return clear;
  endfunction

  cmb_fanout_tree #(
      .WIDTH    (REQ_W),
      .N        (NUM_INST),
      .BROADCAST(1'b1),
      .LEVELS   (FABRIC_LAT)
  ) u_cnt_fanout (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_data (cnt_req),
      .o_data (leaf_req)
  );

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (!rst_n) begin
        answer_r[i] <= '0;
      end else begin
        answer_r[i] <= (leaf_req[i].valid && (32'(leaf_req[i].inst) == i)) ?
            answer_of(count_base, leaf_req[i].word, INST_W'(i)) : '0;
      end
    end
  end

  for (genvar i = 0; i < NUM_INST; i++) begin : g_lost_clear
    assign leaf_lost_clear[i] = leaf_req[i].valid && leaf_req[i].lost_clear
                             && (32'(leaf_req[i].inst) == i);
  end

  cmb_or_tree #(
      .WIDTH (WRAP_WORD_W),
      .N     (NUM_INST),
      .LEVELS(FABRIC_LAT)
  ) u_cnt_return (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_data (answer_r),
      .o_data (cnt_root)
  );

  // RECORD OR TREE
  logic [NUM_INST-1:0][WORD_W-1:0] words;
  logic [  WORD_W-1:0]             words_or;
  logic [  WORD_W-1:0]             rec_root;
  logic                            single;  // at most one driver this cycle
  logic [  WORD_W-1:0]             single_word;

  always_comb begin
    words = '0;
    if (drive_a && (32'(driver_a) < NUM_INST)) words[driver_a] = word_a;
    if (drive_b && (32'(driver_b) < NUM_INST)) words[driver_b] = words[driver_b] | word_b;
    words_or = '0;
    for (int i = 0; i < NUM_INST; i++) words_or = words_or | words[i];
    single = !drive_b || (32'(driver_b) >= NUM_INST);
    single_word = (drive_a && (32'(driver_a) < NUM_INST)) ? word_a : '0;
  end

  cmb_or_tree #(
      .WIDTH (WORD_W),
      .N     (NUM_INST),
      .LEVELS(FABRIC_LAT)
  ) u_rec_return (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_data (words),
      .o_data (rec_root)
  );

  // GHOST
  // Inputs delayed by the fixed latencies, cleared with reset as the trees
  // are. The expected word is taken as the read reaches the wrappers.
  logic     [ FABRIC_LAT-1:0][   NUM_INST-1:0][1:0] pop_hist_r;
  cnt_req_t [ FABRIC_LAT-1:0]                       req_hist_r;
  logic     [ FABRIC_LAT-1:0][     WORD_W-1:0]      or_hist_r;
  logic     [ FABRIC_LAT-1:0]                       single_hist_r;
  logic     [ FABRIC_LAT-1:0][     WORD_W-1:0]      single_word_hist_r;
  logic     [   CNT_WAIT-1:0][WRAP_WORD_W-1:0]      cnt_hist_r;
  logic     [WRAP_WORD_W-1:0]                       cnt_now;
  cnt_req_t                                         req_due;
  logic     [   NUM_INST-1:0]                       lost_clear_due;

  assign req_due = req_hist_r[FABRIC_LAT-1];

  always_comb begin
    cnt_now = '0;
    if (req_due.valid && (32'(req_due.inst) < NUM_INST)) begin
      cnt_now = answer_of(count_base, req_due.word, req_due.inst);
    end
  end

  assign lost_clear_due = lost_clear_of(req_due);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pop_hist_r         <= '0;
      req_hist_r         <= '0;
      or_hist_r          <= '0;
      single_hist_r      <= '1;
      single_word_hist_r <= '0;
      cnt_hist_r         <= '0;
    end else begin
      pop_hist_r         <= {pop_hist_r[FABRIC_LAT-2:0], pop_pair};
      req_hist_r         <= {req_hist_r[FABRIC_LAT-2:0], cnt_req};
      or_hist_r          <= {or_hist_r[FABRIC_LAT-2:0], words_or};
      single_hist_r      <= {single_hist_r[FABRIC_LAT-2:0], single};
      single_word_hist_r <= {single_word_hist_r[FABRIC_LAT-2:0], single_word};
      cnt_hist_r         <= {cnt_hist_r[CNT_WAIT-2:0], cnt_now};
    end
  end

  logic [WRAP_WORD_W-1:0] cnt_expected;

  assign cnt_expected = cnt_hist_r[CNT_WAIT-1];

  // Activity seen by the bench
  assign o_events = {
    rst_n && (leaf_lost_clear != '0),
    rst_n && (cnt_root != '0),
    rst_n && (rec_root != '0) && single_hist_r[FABRIC_LAT-1],
    rst_n && (leaf_pop[NUM_INST-1] == 2'b11),
    rst_n && (leaf_req[0].clear)
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_pop_at_wrapper_f :
  assert property (@(posedge i_clk) !rst_n || (leaf_pop == pop_hist_r[FABRIC_LAT-1]));

  a_req_at_wrapper_f :
  assert property (@(posedge i_clk) !rst_n || (leaf_req == {NUM_INST{req_hist_r[FABRIC_LAT-1]}}));

  a_lost_clear_at_wrapper_f :
  assert property (@(posedge i_clk) !rst_n || (leaf_lost_clear == lost_clear_due));

  a_count_return_f :
  assert property (@(posedge i_clk) !rst_n || (cnt_root == cnt_expected));

  a_or_return_f :
  assert property (@(posedge i_clk) !rst_n || (rec_root == or_hist_r[FABRIC_LAT-1]));

  a_single_driver_f :
  assert property (@(posedge i_clk)
    !rst_n || !single_hist_r[FABRIC_LAT-1] || (rec_root == single_word_hist_r[FABRIC_LAT-1]));

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  for (genvar i = 0; i < NUM_INST; i++) begin : g_check
    a_pop_at_wrapper :
    assert property (@(posedge i_clk) disable iff (!rst_n)
      pop[i] |-> ##FABRIC_LAT (leaf_pop[i][0] && (leaf_pop[i][1] == $past(
        send[i], FABRIC_LAT
    ))));

    a_pop_only_then :
    assert property (@(posedge i_clk) disable iff (!rst_n) leaf_pop[i][0] |-> $past(
        pop[i], FABRIC_LAT
    ));

    a_req_at_wrapper :
    assert property (@(posedge i_clk) disable iff (!rst_n)
      1'b1 |-> ##FABRIC_LAT (leaf_req[i] == $past(
        cnt_req, FABRIC_LAT
    )));
  end

  a_lost_clear_at_wrapper :
  assert property (@(posedge i_clk) disable iff (!rst_n) 1'b1 |-> ##FABRIC_LAT(
      leaf_lost_clear == $past(
      lost_clear_of(cnt_req), FABRIC_LAT
  )));

  a_count_return :
  assert property (@(posedge i_clk) disable iff (!rst_n) 1'b1 |-> ##CNT_WAIT(cnt_root == $past(
      cnt_now, CNT_WAIT
  )));

  a_or_return :
  assert property (@(posedge i_clk) disable iff (!rst_n) 1'b1 |-> ##FABRIC_LAT(rec_root == $past(
      words_or, FABRIC_LAT
  )));

  a_single_driver :
  assert property (@(posedge i_clk) disable iff (!rst_n) single |-> ##FABRIC_LAT(rec_root == $past(
      single_word, FABRIC_LAT
  )));
`endif

endmodule
