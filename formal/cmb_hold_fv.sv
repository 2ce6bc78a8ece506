// Proof wrapper of the fail FIFO hold loop: no compare result lost or duplicated, hold before overflow.
module cmb_hold_fv
  import cmb_pkg::*;
#(
    parameter int unsigned STIM_W = 64
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       3:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned NUM_WRAP = 2;  // wrappers with a fail FIFO
  localparam int unsigned FANOUT = 8;
  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned DEPTH = fail_fifo_depth(NUM_INST);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FLAGS_W = $clog2(RETURN_LAT + 1);
  localparam int unsigned LOAD_W = CNT_W + 2;  // holds any count plus the reads in flight
  localparam int unsigned HOLD_LEVEL = DEPTH - hold_window(NUM_INST) + 1;  // the specification's

  // The first and the last instance, in separate leaves of the hold tree
  // once the build has more than eight.
  localparam int unsigned WRAP_INST[NUM_WRAP] = '{0, NUM_INST - 1};

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets, long
  // runs of fails and collector stalls. Every input sequence stays reachable
  // for the proof.
  logic                rst_n;
  logic                issue_pick;
  logic                read_pick;
  logic [NUM_INST-1:0] member_pick;
  logic [NUM_WRAP-1:0] fail_pick;
  logic [NUM_WRAP-1:0] pop_want;
  logic [NUM_WRAP-1:0] watch_pick;
  logic                capture_hold;
  logic [NUM_WRAP-1:0] send_pick;

  assign rst_n        = |i_stim[7:0];
  assign issue_pick   = i_stim[8] | i_stim[9];
  assign read_pick    = i_stim[10] | i_stim[11];
  assign member_pick  = NUM_INST'(i_stim[12+:NUM_INST]) | {NUM_INST{i_stim[24]}};
  assign fail_pick    = i_stim[25+:NUM_WRAP] | {NUM_WRAP{i_stim[27] & i_stim[28]}};
  assign pop_want     = i_stim[29+:NUM_WRAP] & i_stim[31+:NUM_WRAP] & {NUM_WRAP{i_stim[33]}};
  assign watch_pick   = i_stim[34+:NUM_WRAP] & i_stim[36+:NUM_WRAP];
  assign capture_hold = &i_stim[41:38];
  assign send_pick    = i_stim[42+:NUM_WRAP];

  // ROOT REGISTER
  // The sequencer's rule: an idle slot in every cycle of the hold, otherwise
  // any slot. Only the kind matters below.
  logic  hold;
  slot_t slot_nxt;
  slot_t root_slot_r;

  always_comb begin
    slot_nxt = SLOT_IDLE;
    if (issue_pick && !hold) slot_nxt.kind = read_pick ? OP_READ : OP_WRITE;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      root_slot_r <= SLOT_IDLE;
    end else begin
      root_slot_r <= slot_nxt;
    end
  end

  // FABRIC
  // Wrappers without a FIFO never fail and never hold. The collector's hold
  // is any registered bit.
  slot_t [NUM_INST-1:0] slot;
  logic  [NUM_INST-1:0] member;
  logic  [NUM_INST-1:0] fail_flag;
  logic  [NUM_INST-1:0] hold_req;
  logic  [NUM_INST-1:0] fail_vec;
  logic                 tree_hold;
  logic  [NUM_WRAP-1:0] push;
  logic  [NUM_WRAP-1:0] wrap_hold;

  always_comb begin
    fail_flag = '0;
    hold_req  = '0;
    for (int w = 0; w < NUM_WRAP; w++) begin
      fail_flag[WRAP_INST[w]] = push[w];
      hold_req[WRAP_INST[w]]  = wrap_hold[w];
    end
  end

  cmb_fabric u_fabric (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_slot        (root_slot_r),
      .i_grp_mask    (member_pick),
      .i_run_active  (1'b1),
      .o_slot        (slot),
      .o_member      (member),
      .i_fail_flag   (fail_flag),
      .i_hold_req    (hold_req),
      .i_capture_hold(capture_hold),
      .o_fail_vec    (fail_vec),
      .o_hold        (tree_hold)
  );

  assign hold = tree_hold;

  // WRAPPER PIPELINES
  // A wrapper is a fixed delay of WRAP_FLAG_LAT cycles from its slot to its
  // fail flag, which is also its FIFO push. Any compare read of a member may
  // fail, so the compare itself is left to the free input.
  logic [NUM_WRAP-1:0][WRAP_FLAG_LAT-1:0] reads_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reads_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WRAP; w++) begin
        reads_r[w] <= {
          reads_r[w][WRAP_FLAG_LAT-2:0],
          member[WRAP_INST[w]] && (slot[WRAP_INST[w]].kind == OP_READ)
        };
      end
    end
  end

  // FAIL FIFOS
  // The collector pops only entries that are there, which the collector proof
  // shows, and may otherwise pop at any time or never, with or without a
  // record. The row bit of an entry marks the watched compare result.
  logic [NUM_WRAP-1:0] pop;
  logic [NUM_WRAP-1:0] send;
  logic [NUM_WRAP-1:0] watch_push;
  fail_entry_t [NUM_WRAP-1:0] rec;
  logic [NUM_WRAP-1:0][CNT_W-1:0] count;
  logic [NUM_WRAP-1:0] full;
  logic [NUM_WRAP-1:0] shape_ok;  // pointers in range, write pointer count entries past the read pointer
  logic [NUM_WRAP-1:0] tags_ok;  // the tag bit marks the watched entry alone, every bit fails
  logic [NUM_WRAP-1:0] watch_live_r;
  logic [NUM_WRAP-1:0] watch_done_r;
  logic [NUM_WRAP-1:0][CNT_W-1:0] watch_place_r;

  for (genvar w = 0; w < NUM_WRAP; w++) begin : g_wrap
    mem_addr_t push_addr;

    assign push[w] = reads_r[w][WRAP_FLAG_LAT-1] && fail_pick[w];
    assign pop[w]  = pop_want[w] && (count[w] != '0);
    assign send[w] = pop[w] && send_pick[w];

    always_comb begin
      push_addr     = '0;
      push_addr.row = ROW_W_MAX'(watch_push[w]);
    end

    cmb_wrap_fifo #(
        .INST_IDX(WRAP_INST[w])
    ) u_fifo (
        .i_clk     (i_clk),
        .i_rst_n   (rst_n),
        .i_push    (push[w]),
        .i_addr    (push_addr),
        .i_bits    (DATA_W_MAX'(1)),
        .i_pop     (pop[w]),
        .i_pop_send(send[w]),
        .o_rec     (rec[w]),
        .o_hold_req(wrap_hold[w])
    );

    assign count[w] = u_fifo.count;
    assign full[w]  = u_fifo.full;

    always_comb begin
      logic [PTR_W-1:0] index;
      shape_ok[w] = (32'(u_fifo.u_fifo.wr_ptr_r)
                     == (32'(u_fifo.u_fifo.rd_ptr_r) + 32'(count[w])) % DEPTH)
                  && (32'(u_fifo.u_fifo.rd_ptr_r) < DEPTH) && (32'(count[w]) <= DEPTH);
      tags_ok[w] = 1'b1;
      for (int s = 0; s < DEPTH; s++) begin
        index = PTR_W'((32'(u_fifo.u_fifo.rd_ptr_r) + s) % DEPTH);
        if ((CNT_W'(s) < count[w]) && ((u_fifo.u_fifo.entry_r[index][1]
            != (watch_live_r[w] && (watch_place_r[w] == CNT_W'(s))))
            || !u_fifo.u_fifo.entry_r[index][0])) begin
          tags_ok[w] = 1'b0;
        end
      end
    end
  end

  // GHOST
  // One push per wrapper, picked freely, is followed through its FIFO. Its
  // place counts the entries ahead of it, so it must leave with the pop that
  // finds place 0. The flags on their way back to the collector are counted,
  // so that pushes, entries and fail vector bits can be matched up. The read
  // slots in the fabric are tracked by kind.
  logic [  NUM_WRAP-1:0]              watch_pop;
  logic [  NUM_WRAP-1:0]              watch_sent_r;  // the watched entry left with a record
  logic [  NUM_WRAP-1:0]              sent_r;
  logic [  NUM_WRAP-1:0]              tagged_rec;
  logic [  NUM_WRAP-1:0]              rec_ok;
  logic [  NUM_WRAP-1:0][FLAGS_W-1:0] flags_out_r;  // flags pushed, not yet in the fail vector
  logic [  NUM_WRAP-1:0][  CNT_W-1:0] model_count_r;
  logic [FABRIC_LAT-1:0]              fabric_reads_r;  // read slots on each tree level

  always_comb begin
    for (int w = 0; w < NUM_WRAP; w++) begin
      watch_push[w] = push[w] && watch_pick[w] && !watch_live_r[w] && !watch_done_r[w];
      watch_pop[w] = pop[w] && watch_live_r[w] && (watch_place_r[w] == '0);
      tagged_rec[w] = (rec[w].addr.row[0] == 1'b1);
      rec_ok[w] = sent_r[w] ? (rec[w].bits == DATA_W_MAX'(1)) : (rec[w] == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_live_r   <= '0;
      watch_done_r   <= '0;
      watch_sent_r   <= '0;
      sent_r         <= '0;
      watch_place_r  <= '0;
      flags_out_r    <= '0;
      model_count_r  <= '0;
      fabric_reads_r <= '0;
    end else begin
      watch_sent_r <= watch_pop & send;
      sent_r       <= send;
      for (int w = 0; w < NUM_WRAP; w++) begin
        if (watch_push[w]) begin
          watch_live_r[w]  <= 1'b1;
          watch_place_r[w] <= count[w] - CNT_W'(pop[w]);
        end else if (watch_pop[w]) begin
          watch_live_r[w] <= 1'b0;
          watch_done_r[w] <= 1'b1;
        end else if (pop[w] && watch_live_r[w]) begin
          watch_place_r[w] <= watch_place_r[w] - 1'b1;
        end
        flags_out_r[w]   <= flags_out_r[w] + FLAGS_W'(push[w]) - FLAGS_W'(fail_vec[WRAP_INST[w]]);
        model_count_r[w] <= model_count_r[w] + CNT_W'(push[w]) - CNT_W'(pop[w]);
      end
      fabric_reads_r <= FABRIC_LAT'({fabric_reads_r, root_slot_r.kind == OP_READ});
    end
  end

  // LOOP STATE
  // The proof is by induction, which needs the invariants below. Each read
  // slot between the root register and a FIFO push is a push that the hold
  // can no longer stop, so its FIFO must have room for all of them. A low
  // hold register one or two cycles into the return tree bounds the level
  // that the FIFOs below it can have reached since.
  logic [NUM_WRAP-1:0][ LOAD_W-1:0] load;  // entries plus reads that will reach the FIFO
  logic [NUM_WRAP-1:0][FLAGS_W-1:0] flags_in_tree;
  logic [NUM_WRAP-1:0]              leaf_level_ok;
  logic [NUM_WRAP-1:0]              root_level_ok;
  logic [NUM_WRAP-1:0]              fabric_ok;
  logic [NUM_WRAP-1:0]              hold_reg_ok;

  always_comb begin
    for (int w = 0; w < NUM_WRAP; w++) begin
      load[w] = LOAD_W'(count[w]) + LOAD_W'(root_slot_r.kind == OP_READ);
      for (int l = 0; l < FABRIC_LAT; l++) load[w] = load[w] + LOAD_W'(fabric_reads_r[l]);
      for (int s = 0; s < WRAP_FLAG_LAT; s++) load[w] = load[w] + LOAD_W'(reads_r[w][s]);
      flags_in_tree[w] = FLAGS_W'(u_fabric.fail_leaf_r[WRAP_INST[w]])
                       + FLAGS_W'(u_fabric.fail_root_r[WRAP_INST[w]]);
      leaf_level_ok[w] = u_fabric.hold_leaf_r[WRAP_INST[w]/FANOUT] || (32'(count[w]) <= HOLD_LEVEL);
      root_level_ok[w] = u_fabric.hold_root_r || (32'(count[w]) <= HOLD_LEVEL + 1);
      fabric_ok[w] = ((slot[WRAP_INST[w]].kind == OP_READ) == fabric_reads_r[FABRIC_LAT-1]);
      hold_reg_ok[w] = (wrap_hold[w] == (32'(count[w]) >= HOLD_LEVEL));
    end
  end

  // Activity seen by the bench
  assign o_events = {watch_pop[0], tree_hold && rst_n, push[1] && pop[1], push[0] && wrap_hold[0]};

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_no_overflow_f :
  assert property (@(posedge i_clk) !rst_n || ((push & full & ~pop) == '0));

  a_count_model_f :
  assert property (@(posedge i_clk) !rst_n || (count == model_count_r));

  a_watch_order_f :
  assert property (@(posedge i_clk) !rst_n || ((tagged_rec == watch_sent_r) && (rec_ok == '1)));

  a_watch_inside_f :
  assert property (@(posedge i_clk) !rst_n || ((!watch_live_r[0] || (watch_place_r[0] < count[0]))
    && (!watch_live_r[1] || (watch_place_r[1] < count[1]))));

  a_flags_in_tree_f :
  assert property (@(posedge i_clk) !rst_n || (flags_out_r == flags_in_tree));

  a_empty_no_hold_f :
  assert property (@(posedge i_clk) !rst_n || (((count[0] != '0) || !wrap_hold[0])
    && ((count[1] != '0) || !wrap_hold[1])));

  a_room_for_load_f :
  assert property (@(posedge i_clk) !rst_n || ((32'(load[0]) <= DEPTH) && (32'(load[1]) <= DEPTH)));

  a_hold_levels_f :
  assert property (@(posedge i_clk) !rst_n || ((leaf_level_ok == '1) && (root_level_ok == '1)
    && (hold_reg_ok == '1)));

  a_fifo_state_f :
  assert property (@(posedge i_clk) !rst_n || ((tags_ok == '1) && (shape_ok == '1)
    && (fabric_ok == '1) && ((watch_live_r & watch_done_r) == '0)));

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!rst_n) (push & full & ~pop) == '0);

  a_count_model :
  assert property (@(posedge i_clk) disable iff (!rst_n) count == model_count_r);

  a_watch_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) tagged_rec == watch_sent_r && rec_ok == '1);

  a_watch_inside :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (watch_live_r[0] |-> watch_place_r[0] < count[0])
    and (watch_live_r[1] |-> watch_place_r[1] < count[1]));

  a_flags_in_tree :
  assert property (@(posedge i_clk) disable iff (!rst_n) flags_out_r == flags_in_tree);

  a_empty_no_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    (count[0] == '0 |-> !wrap_hold[0]) and (count[1] == '0 |-> !wrap_hold[1]));

  a_room_for_load :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    32'(load[0]) <= DEPTH && 32'(load[1]) <= DEPTH);

  a_hold_levels :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    leaf_level_ok == '1 && root_level_ok == '1 && hold_reg_ok == '1);

  a_fifo_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) tags_ok == '1 && shape_ok == '1
    && fabric_ok == '1 && (watch_live_r & watch_done_r) == '0);
`endif

endmodule
