// Proof wrapper of the fail collector: every fail popped once, records back in request order, stop before the limit.
module cmb_collector_fv
  import cmb_pkg::*;
#(
    parameter int unsigned STIM_W = 64
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       4:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned ARRIVE_LAT = FABRIC_LAT + WRAP_FLAG_LAT + RETURN_LAT;
  localparam int unsigned RECORD_LAT = record_lat(NUM_INST);
  localparam int unsigned REC_STAGES = RECORD_LAT - FABRIC_LAT;  // wrapper register and OR tree
  localparam int unsigned HOLD_LEVEL = fail_fifo_depth(NUM_INST) - hold_window(NUM_INST);
  localparam int unsigned DEPTH = fail_fifo_depth(NUM_INST);
  localparam int unsigned PENDING_W = $clog2(DEPTH + 2);
  localparam int unsigned LOG_CNT_W = $clog2(LOG_RECORDS + 1);
  localparam int unsigned VEC_CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned VEC_PTR_W = $clog2(DEPTH);
  localparam int unsigned VEC_ENTRY_W = NUM_INST + $bits(tag_t) + $bits(bg_t);
  localparam int unsigned LOAD_W = $clog2(DEPTH + ARRIVE_LAT + 4);
  localparam int unsigned FLIGHT_W = $clog2(RECORD_LAT + 2);
  localparam int unsigned SLOT_NO_W = 6;
  localparam int unsigned WARM_W = $clog2(ARRIVE_LAT + 1);
  localparam int unsigned OVERFLOW_W = 16;

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets and
  // long runs. Every input sequence stays reachable for the proof.
  logic                rst_n;
  logic                start_pick;
  logic                end_pick;
  logic                abort_pick;
  logic                resume_pick;
  logic                issue_pick;
  logic [NUM_INST-1:0] fail_pick;
  logic                stop_en_in;
  logic [         3:0] stop_n_in;
  logic                read_pick;
  logic                trans_in;

  assign rst_n       = |i_stim[7:0];
  assign start_pick  = i_stim[8];
  assign end_pick    = &i_stim[13:9];
  assign abort_pick  = &i_stim[19:14];
  assign resume_pick = i_stim[20] & i_stim[21];
  assign issue_pick  = i_stim[22] | i_stim[23];
  assign fail_pick   = i_stim[24+:NUM_INST] & i_stim[28+:NUM_INST];
  assign stop_en_in  = i_stim[32];
  assign stop_n_in   = i_stim[36:33];
  assign read_pick   = i_stim[37];
  assign trans_in    = i_stim[38] & i_stim[39];

  // RUN, HOLD AND SLOT PIPELINE
  // The collector's hold enters the fabric's root hold register, and the
  // sequencer issues an idle slot in the cycle after it sees that register
  // high. A slot returns its fail vector ARRIVE_LAT cycles after it leaves the
  // root. START waits until the run ended and fail capture is idle, and RESUME
  // reaches the collector one cycle after a decision that saw STATUS.stopped.
  // The register file refuses a transparent START in stop mode. The fail
  // vectors of a transparent run stay free, although no wrapper sends one.
  logic                       running_r;
  logic                       root_hold_r;
  logic                       hold_gate_r;
  logic      [ARRIVE_LAT-1:0] slots_r;
  logic      [ SLOT_NO_W-1:0] slot_no_r;
  logic                       issue;
  logic                       pass_start;
  logic                       abort;
  logic                       resume_r;
  logic      [  NUM_INST-1:0] fail_vec;
  logic                       hold;
  logic                       idle;
  logic                       stopped;
  mode_reg_t                  mode;
  slot_t                      root_slot;

  assign issue      = running_r && !hold_gate_r && issue_pick;
  assign pass_start = start_pick && !running_r && (slots_r == '0) && idle;
  assign abort      = abort_pick && running_r;
  assign fail_vec   = slots_r[ARRIVE_LAT-1] ? fail_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      running_r   <= 1'b0;
      root_hold_r <= 1'b0;
      hold_gate_r <= 1'b0;
      slots_r     <= '0;
      slot_no_r   <= '0;
      resume_r    <= 1'b0;
    end else begin
      if (pass_start) begin
        running_r <= 1'b1;
      end else if (abort || (end_pick && !hold_gate_r)) begin
        running_r <= 1'b0;
      end
      root_hold_r <= hold;
      hold_gate_r <= root_hold_r;
      slots_r     <= {slots_r[ARRIVE_LAT-2:0], issue};
      slot_no_r   <= slot_no_r + SLOT_NO_W'(issue);
      resume_r    <= resume_pick && stopped && !abort && !resume_r;
    end
  end

  always_comb begin
    mode             = '0;
    mode.stop_en     = stop_en_in && !trans_in;
    mode.stop_n      = stop_n_in;
    mode.transparent = trans_in;
    root_slot        = SLOT_IDLE;
    if (issue) begin
      root_slot.kind   = OP_READ;
      root_slot.tag.pc = slot_no_r;
    end
  end

  // POP FAN-OUT, WRAPPERS AND RECORD TREE
  // The record of a pop with send names its wrapper in the row field.
  logic        [  NUM_INST-1:0] pop;
  logic        [  NUM_INST-1:0] pop_send;
  logic        [  NUM_INST-1:0] fan_pop_r                                          [FABRIC_LAT];
  logic        [  NUM_INST-1:0] fan_send_r                                         [FABRIC_LAT];
  logic        [REC_STAGES-1:0] rec_valid_r;  // wrapper register, then the OR tree
  logic        [    INST_W-1:0] rec_inst_r                                         [REC_STAGES];
  logic        [  NUM_INST-1:0] wrap_pop;
  logic        [  NUM_INST-1:0] wrap_send;
  fail_entry_t                  rec;
  reg_req_t                     reg_req;
  reg_rsp_t                     reg_rsp;

  function automatic logic [INST_W-1:0] index_of(input logic [NUM_INST-1:0] onehot);
    logic [INST_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_INST; i++) begin
      if (onehot[i]) index = index | INST_W'(i);
    end
    return index;
  endfunction

  assign wrap_pop  = fan_pop_r[FABRIC_LAT-1];
  assign wrap_send = fan_send_r[FABRIC_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int k = 0; k < FABRIC_LAT; k++) begin
        fan_pop_r[k]  <= '0;
        fan_send_r[k] <= '0;
      end
      rec_valid_r <= '0;
    end else begin
      fan_pop_r[0]  <= pop;
      fan_send_r[0] <= pop_send;
      for (int k = 1; k < FABRIC_LAT; k++) begin
        fan_pop_r[k]  <= fan_pop_r[k-1];
        fan_send_r[k] <= fan_send_r[k-1];
      end
      rec_valid_r <= {rec_valid_r[REC_STAGES-2:0], (wrap_send != '0)};
    end
  end

  always_ff @(posedge i_clk) begin
    rec_inst_r[0] <= index_of(wrap_send);
    for (int k = 1; k < REC_STAGES; k++) rec_inst_r[k] <= rec_inst_r[k-1];
  end

  always_comb begin
    rec = '0;
    if (rec_valid_r[REC_STAGES-1]) begin
      rec.addr.row = ROW_W_MAX'(rec_inst_r[REC_STAGES-1]) + 1'b1;
      rec.bits[0]  = 1'b1;
    end
    reg_req       = '0;
    reg_req.valid = read_pick;
    reg_req.addr  = REG_LOG_BASE;
  end

  // DUT
  cmb_collector u_collector (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_pass_start(pass_start),
      .i_abort     (abort),
      .i_resume    (resume_r),
      .i_mode      (mode),
      .i_root_slot (root_slot),
      .i_fail_vec  (fail_vec),
      .o_pop       (pop),
      .o_pop_send  (pop_send),
      .i_rec       (rec),
      .o_hold      (hold),
      .o_idle      (idle),
      .o_stopped   (stopped),
      .i_reg_req   (reg_req),
      .o_reg_rsp   (reg_rsp)
  );

  // GHOST
  // Entries in each wrapper FIFO as the arriving fail bits and the pops leave
  // them, the stop mode of the pass, the root slot numbers in flight, and both
  // log counters of the cycle before. A wrapper FIFO takes no fail in a
  // transparent pass.
  logic [NUM_INST-1:0][PENDING_W-1:0] pending_r;
  logic [NUM_INST-1:0] pop_empty;
  logic [NUM_INST-1:0] pending_any;
  logic stop_en_r;
  logic trans_r;  // the pass is transparent
  logic [LOG_CNT_W-1:0] stop_limit_r;
  logic [SLOT_NO_W-1:0] slot_tag_r[ARRIVE_LAT];
  logic [WARM_W-1:0] warm_r;  // cycles since the proof began, saturating
  logic count_read_r;
  logic stop_en_seen_r;  // stop mode of the cycle a read was performed
  logic [LOG_CNT_W-1:0] stop_limit_seen_r;
  logic [LOG_CNT_W-1:0] log_count;
  logic count_read;
  logic stalled;
  logic stalled_r;

  always_ff @(posedge i_clk) begin
    slot_tag_r[0] <= root_slot.tag.pc;
    for (int k = 1; k < ARRIVE_LAT; k++) slot_tag_r[k] <= slot_tag_r[k-1];
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      warm_r <= '0;
    end else if (32'(warm_r) < ARRIVE_LAT) begin
      warm_r <= warm_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r         <= '0;
      stop_en_r         <= 1'b0;
      trans_r           <= 1'b0;
      stop_limit_r      <= '0;
      stalled_r         <= 1'b0;
      count_read_r      <= 1'b0;
      stop_en_seen_r    <= 1'b0;
      stop_limit_seen_r <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        pending_r[i] <= pending_r[i] + PENDING_W'(fail_vec[i] && !trans_r)
                      - PENDING_W'(wrap_pop[i]);
      end
      if (pass_start) begin
        stop_en_r    <= mode.stop_en;
        trans_r      <= mode.transparent;
        stop_limit_r <= LOG_CNT_W'(mode.stop_n) + 1'b1;
      end
      stalled_r    <= stalled;
      count_read_r <= read_pick;
      stop_en_seen_r    <= stop_en_r;
      stop_limit_seen_r <= stop_limit_r;
    end
  end

  logic [OVERFLOW_W-1:0] overflow;
  logic [OVERFLOW_W-1:0] overflow_past_r;
  logic [REG_DATA_W-1:0] total;
  logic [REG_DATA_W-1:0] total_past_r;
  logic                  counts_kept_r;  // no reset or pass start in the last cycle

  always_ff @(posedge i_clk) begin
    overflow_past_r <= overflow;
    total_past_r    <= total;
    counts_kept_r   <= rst_n && !pass_start;
  end

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      pop_empty[i]   = wrap_pop[i] && (pending_r[i] == '0);
      pending_any[i] = (pending_r[i] != '0);
    end
  end

  assign overflow = u_collector.overflow_r;
  assign total = u_collector.total_r;
  assign count_read = reg_rsp.hit && !reg_rsp.err;
  assign log_count = reg_rsp.rdata[LOG_CNT_W-1:0];

  // A cycle in count mode with fails waiting and no pop
  assign stalled    = !stop_en_r && (pending_any != '0) && (pop == '0) && (wrap_pop == '0)
                   && (u_collector.pop_flight_r == '0);

  // DESIGN STATE
  // The proof is by induction, which needs the invariants below on the state
  // of the collector. Each is a property of the design in its own right. The
  // vector FIFO depth is W + P, not a power of two, so its pointers wrap at it.
  logic [VEC_CNT_W-1:0] vec_count;
  logic [VEC_PTR_W-1:0] vec_rd_ptr;
  logic [VEC_PTR_W-1:0] vec_wr_ptr;
  logic vec_all_failing;  // every vector held has a fail left
  logic [NUM_INST-1:0] head_vec;
  logic [NUM_INST-1:0] taken;
  logic [NUM_INST-1:0][PENDING_W-1:0] queued;  // fails of each instance held in the vector FIFO
  logic [NUM_INST-1:0][PENDING_W-1:0] unpopped;  // less those requested, plus pops on their way
  logic [LOAD_W-1:0] vec_load;  // vectors held, in flight and still issuable
  logic [LOG_CNT_W-1:0] requested;
  logic [LOG_CNT_W-1:0] written;
  logic [FLIGHT_W-1:0] sends_in_flight;
  logic flight_in_order;  // each send in flight meets its request
  logic record_matches;  // arriving record is the one requested
  logic tag_aligned;  // tags in flight, once their stage has filled
  logic slots_drained;  // stop wait covers the slots in flight
  logic [INST_W-1:0] stage_inst[RECORD_LAT + 1];
  logic stage_valid[RECORD_LAT + 1];

  assign vec_count  = u_collector.u_vec_fifo.count_r;
  assign vec_rd_ptr = u_collector.u_vec_fifo.rd_ptr_r;
  assign vec_wr_ptr = u_collector.u_vec_fifo.wr_ptr_r;
  assign head_vec   = u_collector.head.vec;
  assign taken      = u_collector.taken_r;
  assign requested  = u_collector.requested_r;
  assign written    = u_collector.u_log.count_r;

  always_comb begin
    record_matches = (u_collector.u_log.record_r[written[3:0]].inst
                   == INST_W'(rec.addr.row - 1'b1));
    tag_aligned = 1'b1;
    for (int k = 0; k < ARRIVE_LAT; k++) begin
      if ((32'(warm_r) > k) && (u_collector.info_r[k].tag.pc != slot_tag_r[k])) tag_aligned = 1'b0;
    end
  end

  // Sends from the oldest (record at the collector input) to the newest (o_pop_send)
  always_comb begin
    for (int k = 0; k < REC_STAGES; k++) begin
      stage_valid[k] = rec_valid_r[REC_STAGES-1-k];
      stage_inst[k]  = rec_inst_r[REC_STAGES-1-k];
    end
    for (int k = 0; k < FABRIC_LAT; k++) begin
      stage_valid[REC_STAGES+k] = (fan_send_r[FABRIC_LAT-1-k] != '0);
      stage_inst[REC_STAGES+k]  = index_of(fan_send_r[FABRIC_LAT-1-k]);
    end
    stage_valid[RECORD_LAT] = (pop_send != '0);
    stage_inst[RECORD_LAT]  = index_of(pop_send);
  end

  always_comb begin
    logic [LOG_CNT_W-1:0] index;
    index           = written;
    sends_in_flight = '0;
    flight_in_order = 1'b1;
    for (int k = 0; k <= RECORD_LAT; k++) begin
      if (stage_valid[k]) begin
        if (u_collector.u_log.record_r[index[3:0]].inst != stage_inst[k]) flight_in_order = 1'b0;
        index           = index + 1'b1;
        sends_in_flight = sends_in_flight + 1'b1;
      end
    end
  end

  always_comb begin
    logic [VEC_PTR_W-1:0] index;
    queued          = '0;
    vec_all_failing = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      index = (32'(vec_rd_ptr) + j >= DEPTH) ? VEC_PTR_W'(32'(vec_rd_ptr) + j - DEPTH)
            : VEC_PTR_W'(32'(vec_rd_ptr) + j);
      if ((VEC_CNT_W'(j) < vec_count)
          && (u_collector.u_vec_fifo.entry_r[index][VEC_ENTRY_W-1-:NUM_INST] == '0)) begin
        vec_all_failing = 1'b0;
      end
      for (int i = 0; i < NUM_INST; i++) begin
        if (VEC_CNT_W'(j) < vec_count) begin
          queued[i] = queued[i]
                    + PENDING_W'(u_collector.u_vec_fifo.entry_r[index][VEC_ENTRY_W-NUM_INST+i]);
        end
      end
    end
    for (int i = 0; i < NUM_INST; i++) begin
      unpopped[i] = queued[i] - PENDING_W'(taken[i]) + PENDING_W'(pop[i]);
      for (int k = 0; k < FABRIC_LAT; k++) unpopped[i] = unpopped[i] + PENDING_W'(fan_pop_r[k][i]);
    end
    vec_load = LOAD_W'(vec_count) + LOAD_W'(!hold_gate_r) + LOAD_W'(!root_hold_r) + LOAD_W'(!hold);
    for (int j = 0; j < ARRIVE_LAT; j++) vec_load = vec_load + LOAD_W'(slots_r[j]);
  end

  // A stop hold seen for k cycles has kept every slot younger than k - 2 cycles out
  always_comb begin
    slots_drained = 1'b1;
    for (int j = 0; j < ARRIVE_LAT; j++) begin
      if (slots_r[j] && (j + 3 <= 32'(u_collector.stop_wait_r))) slots_drained = 1'b0;
    end
    if (u_collector.stop_wait_r != '0 && !root_hold_r) slots_drained = 1'b0;
    if (32'(u_collector.stop_wait_r) >= 2 && !hold_gate_r) slots_drained = 1'b0;
  end

  // A transparent pass takes, counts and holds nothing
  logic untouched;

  assign untouched = (pop == '0) && (pop_send == '0) && !hold && !stopped && (vec_count == '0)
                  && (taken == '0) && (requested == '0) && (written == '0) && (overflow == '0)
                  && (total == '0) && !u_collector.stop_en_r;

  // Activity seen by the bench
  assign o_events = {
    trans_r && (fail_vec != '0),
    stopped,
    count_read && (32'(log_count) == LOG_RECORDS),
    hold && rst_n,
    pop_send != '0
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_pop_has_entry_f :
  assert property (@(posedge i_clk) !rst_n || (pop_empty == '0));

  a_one_send_f :
  assert property (@(posedge i_clk)
    !rst_n || (((pop_send & (pop_send - 1'b1)) == '0) && ((pop_send & ~pop) == '0)));

  a_idle_all_popped_f :
  assert property (@(posedge i_clk) !rst_n || !idle || (pending_any == '0));

  a_log_count_range_f :
  assert property (@(posedge i_clk)
    !rst_n || !count_read_r || !count_read || (32'(log_count) <= LOG_RECORDS));

  a_stop_limit_f :
  assert property (@(posedge i_clk)
    !rst_n || !count_read || !stop_en_seen_r || (log_count <= stop_limit_seen_r));

  a_stopped_holds_f :
  assert property (@(posedge i_clk) !rst_n || !stopped || hold);

  a_count_mode_progress_f :
  assert property (@(posedge i_clk) !rst_n || !stalled_r || !stalled);

  a_fails_accounted_f :
  assert property (@(posedge i_clk) !rst_n || (pending_r == unpopped));

  a_records_in_order_f :
  assert property (@(posedge i_clk) !rst_n || (flight_in_order
    && (32'(requested) == 32'(written) + 32'(sends_in_flight))));

  a_record_matches_f :
  assert property (@(posedge i_clk) !rst_n || !u_collector.rec_arrives || record_matches);

  a_flight_matches_f :
  assert property (@(posedge i_clk) !rst_n || ((u_collector.rec_flight_r
    == {rec_valid_r, send_stage_any(
      fan_send_r
  )}) && (u_collector.pop_flight_r == pop_stage_any(
      fan_pop_r
  ))));

  a_tag_aligned_f :
  assert property (@(posedge i_clk) !rst_n || tag_aligned);

  a_compare_aligned_f :
  assert property (@(posedge i_clk) !rst_n || (u_collector.compare_r == slots_r));

  a_taken_on_head_f :
  assert property (@(posedge i_clk) !rst_n || (((taken & ~head_vec) == '0)
    && ((vec_count != '0) || (taken == '0)) && ((vec_count == '0) || (head_vec & ~taken) != '0)));

  a_vec_fifo_shape_f :
  assert property (@(posedge i_clk) !rst_n || ((32'(vec_count) <= DEPTH)
    && (32'(vec_rd_ptr) < DEPTH) && (32'(vec_wr_ptr) < DEPTH)
    && (32'(vec_wr_ptr) == ((32'(vec_rd_ptr) + 32'(vec_count)) % DEPTH)) && vec_all_failing));

  a_vec_fifo_room_f :
  assert property (@(posedge i_clk) !rst_n || ((32'(vec_load) <= DEPTH)
    && (hold || (32'(vec_count) < HOLD_LEVEL))));

  a_stop_hold_f :
  assert property (@(posedge i_clk) !rst_n || hold || !(u_collector.stop_en_r
    && !u_collector.abort_r && (requested == u_collector.stop_at_r)));

  a_records_requested_f :
  assert property (@(posedge i_clk) !rst_n || ((32'(requested) <= LOG_RECORDS)
    && (written <= requested)));

  a_stop_rule_f :
  assert property (@(posedge i_clk) !rst_n || ((!u_collector.stop_hold || slots_drained)
    && (!u_collector.stopped_r || abort || (u_collector.stop_hold && (pop == '0)
    && (u_collector.pop_flight_r == '0) && (sends_in_flight == '0) && (slots_r == '0)
    && (written == requested)))));

  a_stop_mode_latched_f :
  assert property (@(posedge i_clk) !rst_n || ((stop_en_r == u_collector.stop_en_r)
    && (stop_limit_r == u_collector.stop_at_r) && (!stop_en_r || (requested <= stop_limit_r))));

  a_transparent_latched_f :
  assert property (@(posedge i_clk) !rst_n || (trans_r == u_collector.transparent_r));

  a_transparent_takes_nothing_f :
  assert property (@(posedge i_clk) !rst_n || !trans_r || untouched);

  a_log_overflow_saturates_f :
  assert property (@(posedge i_clk) !rst_n || !counts_kept_r || (overflow >= overflow_past_r));

  a_log_total_saturates_f :
  assert property (@(posedge i_clk) !rst_n || !counts_kept_r || (total >= total_past_r));

  function automatic logic [FABRIC_LAT-1:0] send_stage_any(
      input logic [NUM_INST-1:0] stages[FABRIC_LAT]);
    logic [FABRIC_LAT-1:0] any;
    for (int k = 0; k < FABRIC_LAT; k++) any[k] = (stages[k] != '0);
    return any;
  endfunction

  function automatic logic [FABRIC_LAT-1:0] pop_stage_any(
      input logic [NUM_INST-1:0] stages[FABRIC_LAT]);
    logic [FABRIC_LAT-1:0] any;
    for (int k = 0; k < FABRIC_LAT; k++) any[k] = (stages[k] != '0);
    return any;
  endfunction

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else

  // PROPERTIES, SIMULATION FORM
  a_pop_has_entry :
  assert property (@(posedge i_clk) disable iff (!rst_n) pop_empty == '0);

  a_one_send :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(
      pop_send
  ) && (pop_send & ~pop) == '0);

  a_idle_all_popped :
  assert property (@(posedge i_clk) disable iff (!rst_n) idle |-> pending_any == '0);

  a_log_count_range :
  assert property (@(posedge i_clk) disable iff (!rst_n) count_read_r && count_read |->
    32'(log_count) <= LOG_RECORDS);

  a_stop_limit :
  assert property (@(posedge i_clk) disable iff (!rst_n) count_read && stop_en_seen_r |->
    log_count <= stop_limit_seen_r);

  a_stopped_holds :
  assert property (@(posedge i_clk) disable iff (!rst_n) stopped |-> hold);

  a_count_mode_progress :
  assert property (@(posedge i_clk) disable iff (!rst_n) stalled |=> !stalled);

  a_fails_accounted :
  assert property (@(posedge i_clk) disable iff (!rst_n) pending_r == unpopped);

  a_records_in_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) flight_in_order
    && 32'(requested) == 32'(written) + 32'(sends_in_flight));

  a_record_matches :
  assert property (@(posedge i_clk) disable iff (!rst_n) u_collector.rec_arrives |->
    record_matches);

  a_flight_matches :
  assert property (@(posedge i_clk) disable iff (!rst_n) u_collector.rec_flight_r
    == {rec_valid_r, send_stage_any(
      fan_send_r
  )} && u_collector.pop_flight_r == pop_stage_any(
      fan_pop_r
  ));

  a_tag_aligned :
  assert property (@(posedge i_clk) disable iff (!rst_n) tag_aligned);

  a_compare_aligned :
  assert property (@(posedge i_clk) disable iff (!rst_n) u_collector.compare_r == slots_r);

  a_taken_on_head :
  assert property (@(posedge i_clk) disable iff (!rst_n) (taken & ~head_vec) == '0
    && (vec_count != '0 || taken == '0) && (vec_count == '0 || (head_vec & ~taken) != '0));

  a_vec_fifo_shape :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(vec_count) <= DEPTH
    && 32'(vec_rd_ptr) < DEPTH && 32'(vec_wr_ptr) < DEPTH
    && 32'(vec_wr_ptr) == (32'(vec_rd_ptr) + 32'(vec_count)) % DEPTH && vec_all_failing);

  a_vec_fifo_room :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(vec_load) <= DEPTH
    && (hold || 32'(vec_count) < HOLD_LEVEL));

  a_stop_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n) u_collector.stop_en_r
    && !u_collector.abort_r && requested == u_collector.stop_at_r |-> hold);

  a_records_requested :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(requested) <= LOG_RECORDS
    && written <= requested);

  a_stop_drains :
  assert property (@(posedge i_clk) disable iff (!rst_n) u_collector.stop_hold |-> slots_drained);

  a_stop_rule :
  assert property (@(posedge i_clk) disable iff (!rst_n) u_collector.stopped_r && !abort |->
    u_collector.stop_hold && pop == '0 && u_collector.pop_flight_r == '0
    && sends_in_flight == '0 && slots_r == '0 && written == requested);

  a_stop_mode_latched :
  assert property (@(posedge i_clk) disable iff (!rst_n) stop_en_r == u_collector.stop_en_r
    && stop_limit_r == u_collector.stop_at_r && (!stop_en_r || requested <= stop_limit_r));

  a_transparent_latched :
  assert property (@(posedge i_clk) disable iff (!rst_n) trans_r == u_collector.transparent_r);

  a_transparent_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!rst_n) trans_r |-> untouched);

  a_log_overflow_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n) !pass_start |=> overflow >= $past(
      overflow
  ));

  a_log_total_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n) !pass_start |=> total >= $past(total));
`endif

endmodule
