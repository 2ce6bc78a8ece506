// Proof wrapper of the broadcast fabric: every slot at every wrapper once, in order, at the fixed latency.
module cmb_fabric_fv
  import cmb_pkg::*;
#(
    parameter int unsigned STIM_W = 64
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       3:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned SLOT_W = $bits(slot_t);
  localparam int unsigned HOLD_LAT = RETURN_LAT + 1 + FABRIC_LAT;  // hold request to idle slots
  localparam int unsigned CAPTURE_LAT = 2 + FABRIC_LAT;  // collector hold to idle slots
  localparam int unsigned SEEN_W = 2;

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets, short
  // holds and watched slots. Every input sequence stays reachable for the
  // proof. The slot word is left undriven in the proof, so that every bit of
  // it is free, and the bench fills it from the stimulus.
  logic                rst_n;
  logic                issue_pick;
  logic                watch_pick;
  logic                capture_hold;
  logic [NUM_INST-1:0] hold_req;
  logic [NUM_INST-1:0] fail_flag;
  logic [NUM_INST-1:0] grp_mask;
  logic                run_active;
  logic [NUM_INST-1:0] member_in;  // what the root takes as members
  logic [  SLOT_W-1:0] slot_any;

  assign rst_n = |i_stim[5:0];
  assign issue_pick = i_stim[6] | i_stim[7];
  assign watch_pick = &i_stim[10:8];
  assign capture_hold = &i_stim[13:11];
  assign hold_req = i_stim[14+:NUM_INST] & i_stim[23+:NUM_INST] & i_stim[32+:NUM_INST];
  assign run_active = i_stim[41] | i_stim[42];
  assign fail_flag = i_stim[50+:NUM_INST];
  assign grp_mask = i_stim[55+:NUM_INST] | {NUM_INST{i_stim[63]}};
  assign member_in = grp_mask & {NUM_INST{run_active}};

`ifndef FORMAL
  assign slot_any = SLOT_W'({(SLOT_W + STIM_W - 1) / STIM_W{i_stim}});
`endif

  // ROOT REGISTER
  // The sequencer's rule: an idle slot in every cycle of the hold, otherwise
  // any slot. The watched slot is the only one that carries tag bit 0 set.
  logic  hold;
  logic  issue;
  logic  watch_issue;
  logic  watch_used_r;
  slot_t slot_nxt;
  slot_t root_slot_r;

  assign issue       = issue_pick && !hold;
  assign watch_issue = issue && watch_pick && !watch_used_r;

  always_comb begin
    slot_nxt = SLOT_IDLE;
    if (issue) begin
      slot_nxt = slot_t'(slot_any);
      slot_nxt.tag.pc[0] = watch_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      root_slot_r  <= SLOT_IDLE;
      watch_used_r <= 1'b0;
    end else begin
      root_slot_r  <= slot_nxt;
      watch_used_r <= watch_used_r || watch_issue;
    end
  end

  // DUT
  slot_t [NUM_INST-1:0] slot;
  logic  [NUM_INST-1:0] member;
  logic  [NUM_INST-1:0] fail_vec;
  logic                 tree_hold;

  cmb_fabric u_fabric (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_slot        (root_slot_r),
      .i_grp_mask    (grp_mask),
      .i_run_active  (run_active),
      .o_slot        (slot),
      .o_member      (member),
      .i_fail_flag   (fail_flag),
      .i_hold_req    (hold_req),
      .i_capture_hold(capture_hold),
      .o_fail_vec    (fail_vec),
      .o_hold        (tree_hold)
  );

  assign hold = tree_hold;

  // GHOST
  // The root stream and the gated group mask delayed by the fabric latency, the
  // return inputs delayed by the return latency, whether a hold request was
  // raised in each of the last cycles, and how often each wrapper has seen
  // the watched slot. Everything clears with reset, as the fabric does.
  slot_t [ FABRIC_LAT-1:0]               slot_hist_r;
  logic  [ FABRIC_LAT-1:0][NUM_INST-1:0] mask_hist_r;
  logic  [ RETURN_LAT-1:0][NUM_INST-1:0] fail_hist_r;
  logic  [ RETURN_LAT-1:0]               hold_hist_r;
  logic  [   HOLD_LAT-1:0]               raised_hist_r;
  logic  [CAPTURE_LAT-1:0]               capture_hist_r;
  logic  [   NUM_INST-1:0][  SEEN_W-1:0] seen_r;
  logic  [ FABRIC_LAT-1:0]               watch_hist_r;
  logic  [   NUM_INST-1:0]               watch_member_r;  // group mask of the watched slot
  logic  [   NUM_INST-1:0]               watch_here;
  logic                                  watch_due;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slot_hist_r    <= {FABRIC_LAT{SLOT_IDLE}};
      mask_hist_r    <= '0;
      fail_hist_r    <= '0;
      hold_hist_r    <= '0;
      raised_hist_r  <= '0;
      capture_hist_r <= '0;
      seen_r         <= '0;
      watch_hist_r   <= '0;
      watch_member_r <= '0;
    end else begin
      slot_hist_r <= {slot_hist_r[FABRIC_LAT-2:0], root_slot_r};
      mask_hist_r <= {mask_hist_r[FABRIC_LAT-2:0], member_in};
      fail_hist_r <= {fail_hist_r[RETURN_LAT-2:0], fail_flag};
      hold_hist_r <= {hold_hist_r[RETURN_LAT-2:0], |hold_req};
      raised_hist_r <= {raised_hist_r[HOLD_LAT-2:0], |hold_req};
      capture_hist_r <= {capture_hist_r[CAPTURE_LAT-2:0], capture_hold};
      watch_hist_r <= {watch_hist_r[FABRIC_LAT-2:0], root_slot_r.tag.pc[0]};
      if (root_slot_r.tag.pc[0]) watch_member_r <= member_in;
      for (int i = 0; i < NUM_INST; i++) begin
        if (watch_here[i] && (seen_r[i] != '1)) seen_r[i] <= seen_r[i] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) watch_here[i] = member[i] && slot[i].tag.pc[0];
  end

  assign watch_due = watch_hist_r[FABRIC_LAT-1];

  // Activity seen by the bench
  assign o_events = {
    watch_due && rst_n, tree_hold && rst_n, (member != '0) && (slot[0].kind != OP_IDLE), issue
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_slot_latency_f :
  assert property (@(posedge i_clk) !rst_n || (slot == {NUM_INST{slot_hist_r[FABRIC_LAT-1]}}));

  a_member_latency_f :
  assert property (@(posedge i_clk) !rst_n || (member == mask_hist_r[FABRIC_LAT-1]));

  a_watch_once_f :
  assert property (@(posedge i_clk) !rst_n || ((seen_r & {NUM_INST{2'b10}}) == '0));

  a_watch_arrives_f :
  assert property (@(posedge i_clk) !rst_n || !watch_due || (watch_here == watch_member_r));

  a_watch_only_then_f :
  assert property (@(posedge i_clk) !rst_n || watch_due || (watch_here == '0));

  a_hold_idle_f :
  assert property (@(posedge i_clk)
    !rst_n || !raised_hist_r[HOLD_LAT-1] || (slot == {NUM_INST{SLOT_IDLE}}));

  a_capture_idle_f :
  assert property (@(posedge i_clk)
    !rst_n || !capture_hist_r[CAPTURE_LAT-1] || (slot == {NUM_INST{SLOT_IDLE}}));

  a_fail_return_f :
  assert property (@(posedge i_clk) !rst_n || (fail_vec == fail_hist_r[RETURN_LAT-1]));

  a_hold_return_f :
  assert property (@(posedge i_clk)
    !rst_n || (tree_hold == (hold_hist_r[RETURN_LAT-1] || capture_hist_r[0])));

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  a_slot_latency :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    slot == {NUM_INST{slot_hist_r[FABRIC_LAT-1]}});

  a_member_latency :
  assert property (@(posedge i_clk) disable iff (!rst_n) member == mask_hist_r[FABRIC_LAT-1]);

  a_watch_once :
  assert property (@(posedge i_clk) disable iff (!rst_n) (seen_r & {NUM_INST{2'b10}}) == '0);

  a_watch_arrives :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    watch_issue |=> ##FABRIC_LAT watch_here == watch_member_r);

  a_watch_only_then :
  assert property (@(posedge i_clk) disable iff (!rst_n) !watch_due |-> watch_here == '0);

  a_hold_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    raised_hist_r[HOLD_LAT-1] |-> slot == {NUM_INST{SLOT_IDLE}});

  a_capture_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    capture_hist_r[CAPTURE_LAT-1] |-> slot == {NUM_INST{SLOT_IDLE}});

  a_fail_return :
  assert property (@(posedge i_clk) disable iff (!rst_n) fail_vec == fail_hist_r[RETURN_LAT-1]);

  a_hold_return :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    tree_hold == (hold_hist_r[RETURN_LAT-1] || capture_hist_r[0]));
`endif

endmodule
