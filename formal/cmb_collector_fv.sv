// Proof wrapper of the fail collector: every fail popped once, log within 16 records, stop before the limit.
module cmb_collector_fv
  import cmb_pkg::*;
#(
    parameter int unsigned STIM_W = 64
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       3:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned ARRIVE_LAT = fabric_levels(NUM_INST) + WRAP_FLAG_LAT + RETURN_LAT;
  localparam int unsigned PENDING_W = $clog2(FAIL_FIFO_DEPTH + 2);
  localparam int unsigned LOG_CNT_W = $clog2(LOG_RECORDS + 1);
  localparam int unsigned VEC_CNT_W = $clog2(FAIL_FIFO_DEPTH + 1);
  localparam int unsigned VEC_PTR_W = $clog2(FAIL_FIFO_DEPTH);
  localparam int unsigned VEC_ENTRY_W = NUM_INST + $bits(tag_t) + $bits(bg_t);
  localparam int unsigned SLOTS_W = $clog2(ARRIVE_LAT + 1);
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

  // RUN AND SLOT PIPELINE
  // The sequencer issues while a run is on and its registered hold is low. A
  // slot returns its fail vector ARRIVE_LAT cycles later. START waits until
  // the run ended and fail capture is idle, and RESUME reaches the collector
  // one cycle after a write that saw STATUS.stopped, as in the register file.
  logic                       running_r;
  logic                       hold_seen_r;
  logic      [ARRIVE_LAT-1:0] slots_r;
  logic                       issue;
  logic                       pass_start;
  logic                       abort;
  logic                       resume_r;
  logic      [  NUM_INST-1:0] fail_vec;
  logic                       hold;
  logic                       idle;
  logic                       stopped;
  mode_reg_t                  mode;

  assign issue      = running_r && !hold_seen_r && issue_pick;
  assign pass_start = start_pick && !running_r && (slots_r == '0) && idle;
  assign abort      = abort_pick && running_r;
  assign fail_vec   = slots_r[ARRIVE_LAT-1] ? fail_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      running_r   <= 1'b0;
      hold_seen_r <= 1'b0;
      slots_r     <= '0;
      resume_r    <= 1'b0;
    end else begin
      if (pass_start) begin
        running_r <= 1'b1;
      end else if (abort || (end_pick && !hold)) begin
        running_r <= 1'b0;
      end
      hold_seen_r <= hold;
      slots_r     <= {slots_r[ARRIVE_LAT-2:0], issue};
      resume_r    <= resume_pick && stopped;
    end
  end

  always_comb begin
    mode         = '0;
    mode.stop_en = stop_en_in;
    mode.stop_n  = stop_n_in;
  end

  // DUT
  // Record contents are not checked here, so tags and fail entries are 0.
  logic        [NUM_INST-1:0] pop;
  fail_entry_t [NUM_INST-1:0] fifo_entry;
  reg_req_t                   reg_req;
  reg_rsp_t                   reg_rsp;

  assign fifo_entry = '0;

  always_comb begin
    reg_req       = '0;
    reg_req.valid = read_pick;
    reg_req.addr  = REG_LOG_BASE;
  end

  cmb_collector u_collector (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_pass_start(pass_start),
      .i_abort     (abort),
      .i_resume    (resume_r),
      .i_mode      (mode),
      .i_fail_vec  (fail_vec),
      .i_cmp_tag   ('0),
      .i_cmp_bg    ('0),
      .o_fifo_pop  (pop),
      .i_fifo_entry(fifo_entry),
      .o_hold      (hold),
      .o_idle      (idle),
      .o_stopped   (stopped),
      .i_reg_req   (reg_req),
      .o_reg_rsp   (reg_rsp)
  );

  // GHOST
  // Entries in each wrapper FIFO as the arriving fail bits and the pops leave
  // them, the stop mode of the pass, and both log counters of the cycle before.
  logic [ NUM_INST-1:0][PENDING_W-1:0] pending_r;
  logic [ NUM_INST-1:0]                pop_empty;
  logic [ NUM_INST-1:0]                pending_any;
  logic                                stop_en_r;
  logic [LOG_CNT_W-1:0]                stop_limit_r;
  logic [LOG_CNT_W-1:0]                log_count;
  logic                                count_read;
  logic                                stalled;
  logic                                stalled_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r    <= '0;
      stop_en_r    <= 1'b0;
      stop_limit_r <= '0;
      stalled_r    <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        pending_r[i] <= pending_r[i] + PENDING_W'(fail_vec[i]) - PENDING_W'(pop[i]);
      end
      if (pass_start) begin
        stop_en_r    <= mode.stop_en;
        stop_limit_r <= LOG_CNT_W'(mode.stop_n) + 1'b1;
      end
      stalled_r <= stalled;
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
      pop_empty[i]   = pop[i] && (pending_r[i] == '0);
      pending_any[i] = (pending_r[i] != '0);
    end
  end

  assign overflow   = u_collector.overflow_r;
  assign total      = u_collector.total_r;
  assign count_read = reg_rsp.hit && !reg_rsp.err;
  assign log_count  = reg_rsp.rdata[LOG_CNT_W-1:0];

  // A cycle in count mode with fails waiting and no pop
  assign stalled    = !stop_en_r && (pending_any != '0) && (pop == '0);

  // DESIGN STATE
  // The proof is by induction, which needs the invariants below on the state
  // of the collector. Each is a property of the design in its own right. The
  // vector FIFO depth is a power of two, so its read index wraps by width.
  logic [VEC_CNT_W-1:0]                vec_count;
  logic [VEC_PTR_W-1:0]                vec_rd_ptr;
  logic [VEC_PTR_W-1:0]                vec_wr_ptr;
  logic                                vec_all_failing;  // every vector held has a fail left
  logic [ NUM_INST-1:0]                head_vec;
  logic [ NUM_INST-1:0]                taken;
  logic [ NUM_INST-1:0][PENDING_W-1:0] queued;  // fails of each instance held in the vector FIFO
  logic [ NUM_INST-1:0][PENDING_W-1:0] unpopped;  // less those requested, plus pops on their way
  logic [  SLOTS_W-1:0]                in_flight;
  logic [PENDING_W-1:0]                vec_load;  // vectors held and still to arrive
  logic [LOG_CNT_W-1:0]                requested;
  logic [LOG_CNT_W-1:0]                written;
  logic                                reading;
  logic                                writing;
  logic                                pop_one;

  assign vec_count  = u_collector.u_vec_fifo.count_r;
  assign vec_rd_ptr = u_collector.u_vec_fifo.rd_ptr_r;
  assign vec_wr_ptr = u_collector.u_vec_fifo.wr_ptr_r;
  assign head_vec   = u_collector.head.vec;
  assign taken      = u_collector.taken_r;
  assign requested  = u_collector.requested_r;
  assign written    = u_collector.u_log.count_r;
  assign reading    = u_collector.read_r;
  assign writing    = u_collector.rec_valid_r;
  assign pop_one    = (pop != '0) && ((pop & (pop - 1'b1)) == '0);

  always_comb begin
    logic [VEC_PTR_W-1:0] index;
    queued          = '0;
    in_flight       = '0;
    vec_all_failing = 1'b1;
    for (int j = 0; j < FAIL_FIFO_DEPTH; j++) begin
      index = vec_rd_ptr + VEC_PTR_W'(j);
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
    end
    for (int j = 0; j < ARRIVE_LAT; j++) in_flight = in_flight + SLOTS_W'(slots_r[j]);
    vec_load = PENDING_W'(vec_count) + PENDING_W'(in_flight);
  end

  // Activity seen by the bench
  assign o_events = {
    stopped, count_read && (32'(log_count) == LOG_RECORDS), hold && rst_n, pop != '0
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_pop_has_entry_f :
  assert property (@(posedge i_clk) !rst_n || (pop_empty == '0));

  a_idle_all_popped_f :
  assert property (@(posedge i_clk) !rst_n || !idle || (pending_any == '0));

  a_log_count_range_f :
  assert property (@(posedge i_clk)
    !rst_n || !count_read || (reg_rsp.rdata == REG_DATA_W'(log_count))
    && (32'(log_count) <= LOG_RECORDS));

  a_stop_limit_f :
  assert property (@(posedge i_clk)
    !rst_n || !count_read || !stop_en_r || (log_count <= stop_limit_r));

  a_stopped_holds_f :
  assert property (@(posedge i_clk) !rst_n || !stopped || hold);

  a_count_mode_progress_f :
  assert property (@(posedge i_clk) !rst_n || !stalled_r || !stalled);

  a_fails_accounted_f :
  assert property (@(posedge i_clk) !rst_n || (pending_r == unpopped));

  a_taken_on_head_f :
  assert property (@(posedge i_clk) !rst_n || (((taken & ~head_vec) == '0)
    && ((vec_count != '0) || (taken == '0)) && ((vec_count == '0) || (head_vec & ~taken) != '0)));

  a_vec_fifo_shape_f :
  assert property (@(posedge i_clk) !rst_n || ((32'(vec_count) <= FAIL_FIFO_DEPTH)
    && (vec_wr_ptr == vec_rd_ptr + VEC_PTR_W'(vec_count)) && vec_all_failing));

  a_vec_fifo_room_f :
  assert property (@(posedge i_clk) !rst_n || ((32'(vec_load) <= FAIL_FIFO_DEPTH)
    && (hold_seen_r || (32'(vec_load) < FAIL_FIFO_DEPTH))));

  a_records_requested_f :
  assert property (@(posedge i_clk) !rst_n || ((32'(requested) <= LOG_RECORDS)
    && ((written + LOG_CNT_W'(reading) + LOG_CNT_W'(writing)) <= requested)));

  a_reads_drained_f :
  assert property (@(posedge i_clk) !rst_n || ((!reading || pop_one)
    && (!u_collector.stopped_r || abort || (u_collector.stop_hold && (pop == '0) && !writing))));

  a_stop_mode_latched_f :
  assert property (@(posedge i_clk) !rst_n || ((stop_en_r == u_collector.stop_en_r)
    && (stop_limit_r == u_collector.stop_at_r) && (!stop_en_r || (requested <= stop_limit_r))));

  a_log_overflow_saturates_f :
  assert property (@(posedge i_clk) !rst_n || !counts_kept_r || (overflow >= overflow_past_r));

  a_log_total_saturates_f :
  assert property (@(posedge i_clk) !rst_n || !counts_kept_r || (total >= total_past_r));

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

  a_idle_all_popped :
  assert property (@(posedge i_clk) disable iff (!rst_n) idle |-> pending_any == '0);

  a_log_count_range :
  assert property (@(posedge i_clk) disable iff (!rst_n) count_read |->
    reg_rsp.rdata == REG_DATA_W'(log_count) && 32'(log_count) <= LOG_RECORDS);

  a_stop_limit :
  assert property (@(posedge i_clk) disable iff (!rst_n) count_read && stop_en_r |->
    log_count <= stop_limit_r);

  a_stopped_holds :
  assert property (@(posedge i_clk) disable iff (!rst_n) stopped |-> hold);

  a_count_mode_progress :
  assert property (@(posedge i_clk) disable iff (!rst_n) stalled |=> !stalled);

  a_fails_accounted :
  assert property (@(posedge i_clk) disable iff (!rst_n) pending_r == unpopped);

  a_taken_on_head :
  assert property (@(posedge i_clk) disable iff (!rst_n) (taken & ~head_vec) == '0
    && (vec_count != '0 || taken == '0) && (vec_count == '0 || (head_vec & ~taken) != '0));

  a_vec_fifo_shape :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(vec_count) <= FAIL_FIFO_DEPTH
    && vec_wr_ptr == vec_rd_ptr + VEC_PTR_W'(vec_count) && vec_all_failing);

  a_vec_fifo_room :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    32'(vec_load) <= FAIL_FIFO_DEPTH && (hold_seen_r || 32'(vec_load) < FAIL_FIFO_DEPTH));

  a_records_requested :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(requested) <= LOG_RECORDS
    && written + LOG_CNT_W'(reading) + LOG_CNT_W'(writing) <= requested);

  a_read_pops_one :
  assert property (@(posedge i_clk) disable iff (!rst_n) reading |-> pop_one);

  a_stopped_drained :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    u_collector.stopped_r && !abort |-> u_collector.stop_hold && pop == '0 && !writing);

  a_stop_mode_latched :
  assert property (@(posedge i_clk) disable iff (!rst_n) stop_en_r == u_collector.stop_en_r
    && stop_limit_r == u_collector.stop_at_r && (!stop_en_r || requested <= stop_limit_r));

  a_log_overflow_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n) !pass_start |=> overflow >= $past(
      overflow
  ));

  a_log_total_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n) !pass_start |=> total >= $past(total));
`endif

endmodule
