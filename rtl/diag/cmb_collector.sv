// Fail collector: vector FIFO, 16-record log, overflow counter, stop and resume.
module cmb_collector
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    // run control
    input logic      i_pass_start,  // START accepted or retest pass begins, log and counters clear
    input logic      i_abort,       // accepted ABORT while busy
    input logic      i_resume,      // accepted RESUME
    input mode_reg_t i_mode,

    // root slot and the fail vectors of the return tree
    input slot_t                i_root_slot,
    input logic  [NUM_INST-1:0] i_fail_vec,

    // wrapper fail FIFOs, through the pop fan-out and the record OR tree
    output logic        [NUM_INST-1:0] o_pop,
    output logic        [NUM_INST-1:0] o_pop_send,
    input  fail_entry_t                i_rec,

    // flow control and status
    output logic o_hold,    // into the fabric's root hold register
    output logic o_idle,    // nothing pending anywhere in fail capture
    output logic o_stopped, // STATUS.stopped

    // registers 0x040 to 0x05F and 0x100 to 0x1FF
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp
);

  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned ARRIVE_LAT = FABRIC_LAT + WRAP_FLAG_LAT + RETURN_LAT;  // root slot to vector
  localparam int unsigned RECORD_LAT = record_lat(NUM_INST);
  localparam int unsigned VEC_DEPTH = fail_fifo_depth(NUM_INST);
  localparam int unsigned HOLD_WINDOW = hold_window(NUM_INST);
  localparam int unsigned HOLD_LEVEL = VEC_DEPTH - HOLD_WINDOW;
  localparam int unsigned DRAIN = ARRIVE_LAT + 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);
  localparam int unsigned VEC_CNT_W = $clog2(VEC_DEPTH + 1);
  localparam int unsigned LOG_CNT_W = $clog2(LOG_RECORDS + 1);
  localparam int unsigned HITS_W = $clog2(NUM_INST + 1);
  localparam int unsigned OVERFLOW_W = 16;
  localparam int unsigned REC_IDX_W = $clog2(LOG_RECORDS);
  localparam int unsigned WORD_IDX_W = $clog2(LOG_WORDS);

  localparam logic [REG_ADDR_W-1:0] REG_LOG_COUNT = REG_LOG_BASE;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_OVERFLOW = REG_LOG_BASE + 10'd1;
  localparam logic [REG_ADDR_W-1:0] REG_LOG_TOTAL = REG_LOG_BASE + 10'd2;
  localparam int unsigned LOG_SPAN_W = REC_IDX_W + WORD_IDX_W;

  typedef struct packed {
    tag_t tag;
    bg_t  bg;
  } slot_info_t;

  typedef struct packed {
    logic [NUM_INST-1:0] vec;
    tag_t                tag;
    bg_t                 bg;
  } vec_entry_t;

  function automatic logic [INST_W-1:0] onehot_index(input logic [NUM_INST-1:0] onehot);
    logic [INST_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      if (onehot[i]) index = index | INST_W'(i);
    end
    return index;
  endfunction

  function automatic logic [HITS_W-1:0] ones(input logic [NUM_INST-1:0] bits);
    logic [HITS_W-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) sum = sum + HITS_W'(bits[i]);
    return sum;
  endfunction

  // SLOT TAG DELAY
  // Tag and background of every root slot wait here until its fail vector
  // returns. They have no reset, only the stage that meets a vector is read.
  slot_info_t                  info_r                                         [ARRIVE_LAT];
  logic       [ARRIVE_LAT-1:0] compare_r;  // read and compare slots in flight

  always_ff @(posedge i_clk) begin
    info_r[0] <= '{tag: i_root_slot.tag, bg: i_root_slot.bg};
    for (int unsigned i = 1; i < ARRIVE_LAT; i++) info_r[i] <= info_r[i-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_r <= '0;
    end else begin
      compare_r <= {compare_r[ARRIVE_LAT-2:0], (i_root_slot.kind == OP_READ)};
    end
  end

  // RUN MODE
  // Stop mode is latched per pass, so a MODE write between runs cannot raise a
  // stop hold while idle. A transparent run compares by signature in the
  // wrappers, and its fail vectors are not taken.
  logic                 transparent_r;
  logic                 stop_en_r;
  logic [LOG_CNT_W-1:0] stop_at_r;
  logic                 abort_r;
  logic                 aborting;
  logic                 stop_en_nxt;
  logic [LOG_CNT_W-1:0] stop_at_nxt;
  logic                 abort_nxt;

  always_comb begin
    stop_en_nxt = stop_en_r;
    stop_at_nxt = stop_at_r;
    abort_nxt   = abort_r | i_abort;
    if (i_pass_start) begin
      stop_en_nxt = i_mode.stop_en & !i_mode.transparent;
      stop_at_nxt = LOG_CNT_W'(i_mode.stop_n) + 1'b1;
      abort_nxt   = i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transparent_r <= 1'b0;
      stop_en_r     <= 1'b0;
      stop_at_r     <= '0;
      abort_r       <= 1'b0;
    end else begin
      if (i_pass_start) begin
        transparent_r <= i_mode.transparent;
      end
      stop_en_r <= stop_en_nxt;
      stop_at_r <= stop_at_nxt;
      abort_r   <= abort_nxt;
    end
  end

  assign aborting = abort_r | i_abort;

  // VECTOR FIFO
  vec_entry_t                 vec_in;
  vec_entry_t                 head;
  logic                       vec_arrives;
  logic                       vec_push;
  logic                       vec_pop;
  logic                       vec_empty;
  logic                       vec_full;
  logic       [VEC_CNT_W-1:0] vec_count;

  assign vec_in = '{vec: i_fail_vec, tag: info_r[ARRIVE_LAT-1].tag, bg: info_r[ARRIVE_LAT-1].bg};
  assign vec_arrives = (i_fail_vec != '0) && !transparent_r;

  cmb_fifo #(
      .DEPTH(VEC_DEPTH),
      .WIDTH($bits(vec_entry_t))
  ) u_vec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (vec_push),
      .i_data (vec_in),
      .i_pop  (vec_pop),
      .o_data (head),
      .o_empty(vec_empty),
      .o_full (vec_full),
      .o_count(vec_count)
  );

  // DECISION
  // One decision per cycle on the oldest pending vector. With the vector FIFO
  // empty that is the arriving vector, which is pushed only if bits of it are
  // left. Bits already requested are masked, so a vector leaves only with its
  // last bit.
  vec_entry_t                 cur;
  logic                       cur_valid;
  logic       [ NUM_INST-1:0] taken_r;
  logic       [LOG_CNT_W-1:0] requested_r;  // records requested since START or RESUME
  logic       [LOG_CNT_W-1:0] requested_nxt;
  logic       [ NUM_INST-1:0] remaining;
  logic       [ NUM_INST-1:0] lowest;
  logic                       last_bit;
  logic                       log_full;
  logic                       stop_hold;
  logic                       decide;
  logic                       take_one;
  logic                       take_all;
  logic                       consumed;
  logic       [ NUM_INST-1:0] pop_nxt;

  assign cur       = vec_empty ? vec_in : head;
  assign cur_valid = !vec_empty || vec_arrives;
  assign remaining = cur_valid ? (cur.vec & ~taken_r) : '0;
  assign lowest    = remaining & (~remaining + NUM_INST'(1));
  assign last_bit  = ((remaining & ~lowest) == '0);
  assign log_full  = (32'(requested_r) == LOG_RECORDS);
  assign stop_hold = stop_en_r && !aborting && (requested_r == stop_at_r);
  assign decide    = cur_valid && !stop_hold;
  assign take_one  = decide && !aborting && !log_full;
  assign take_all  = decide && (aborting || log_full);
  assign consumed  = take_all || (take_one && last_bit);
  assign vec_push  = vec_arrives && !(vec_empty && consumed);
  assign vec_pop   = !vec_empty && consumed;
  assign pop_nxt   = take_one ? lowest : (take_all ? remaining : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else if (consumed) begin
      taken_r <= '0;
    end else if (take_one) begin
      taken_r <= taken_r | lowest;
    end
  end

  // POP AND RECORD RETURN
  // A pop reaches its wrapper FABRIC_LAT cycles after o_pop, and the record of
  // a pop with send reaches i_rec RECORD_LAT cycles after it. Both stay in
  // flight here so that stopped and idle wait for them.
  logic [  NUM_INST-1:0] pop_r;
  logic [  NUM_INST-1:0] send_r;
  logic [FABRIC_LAT-1:0] pop_flight_r;
  logic [RECORD_LAT-1:0] rec_flight_r;
  logic [    HITS_W-1:0] counted_r;
  logic                  rec_arrives;
  logic                  read_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_r        <= '0;
      send_r       <= '0;
      pop_flight_r <= '0;
      rec_flight_r <= '0;
      counted_r    <= '0;
    end else begin
      pop_r           <= pop_nxt;
      send_r          <= take_one ? lowest : '0;
      pop_flight_r[0] <= (pop_r != '0);
      rec_flight_r[0] <= (send_r != '0);
      for (int unsigned i = 1; i < FABRIC_LAT; i++) pop_flight_r[i] <= pop_flight_r[i-1];
      for (int unsigned i = 1; i < RECORD_LAT; i++) rec_flight_r[i] <= rec_flight_r[i-1];
      counted_r <= (take_all && !aborting) ? ones(remaining) : '0;
    end
  end

  assign o_pop       = pop_r;
  assign o_pop_send  = send_r;
  assign rec_arrives = rec_flight_r[RECORD_LAT-1];
  assign read_idle   = (pop_r == '0) && (pop_flight_r == '0) && (rec_flight_r == '0);

  // COUNTERS
  // A CTRL write carries one command, and stopped falls as an ABORT arrives,
  // so RESUME never meets an abort here. If it did, the abort would win and
  // the log would stay readable.
  logic                  stopped_r;
  logic                  resume_ok;
  logic                  log_clear;
  logic [OVERFLOW_W-1:0] overflow_r;
  logic [  OVERFLOW_W:0] overflow_sum;
  logic [REG_DATA_W-1:0] total_r;
  logic [ LOG_CNT_W-1:0] log_count;

  assign resume_ok     = i_resume && stopped_r && !aborting;
  assign log_clear     = i_pass_start || resume_ok;
  assign overflow_sum  = {1'b0, overflow_r} + (OVERFLOW_W + 1)'(counted_r);
  assign requested_nxt = log_clear ? '0 : (requested_r + LOG_CNT_W'(take_one));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      requested_r <= '0;
      overflow_r  <= '0;
      total_r     <= '0;
    end else begin
      requested_r <= requested_nxt;

      if (i_pass_start) begin
        overflow_r <= '0;
      end else if (overflow_sum[OVERFLOW_W]) begin
        overflow_r <= '1;
      end else begin
        overflow_r <= overflow_sum[OVERFLOW_W-1:0];
      end

      if (i_pass_start) begin
        total_r <= '0;
      end else if (rec_arrives && total_r != '1) begin
        total_r <= total_r + 1'b1;
      end
    end
  end

  // HOLD
  // The hold register is loaded from the next cycle's state, the vector count
  // taken with the arriving vector and before the pop, so the register costs
  // no window. The vector FIFO then has the same window as a wrapper FIFO.
  logic hold_r;
  logic hold_nxt;
  logic vec_hold;

  assign vec_hold = (32'(vec_count) + 32'(vec_arrives)) >= HOLD_LEVEL;
  assign hold_nxt = (stop_en_nxt && !abort_nxt && (requested_nxt == stop_at_nxt)) || vec_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
    end
  end

  assign o_hold = hold_r;

  // STOP STATUS
  // Stopped waits for the last slot issued before the stop hold to return and
  // for every pop and record to land, so RESUME can never clear a record in
  // flight.
  logic [DRAIN_W-1:0] stop_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_wait_r <= '0;
      stopped_r   <= 1'b0;
    end else begin
      if (!stop_hold) begin
        stop_wait_r <= '0;
      end else if (32'(stop_wait_r) != DRAIN) begin
        stop_wait_r <= stop_wait_r + 1'b1;
      end

      if (i_pass_start || aborting || resume_ok) begin
        stopped_r <= 1'b0;
      end else if (stop_hold && 32'(stop_wait_r) == DRAIN && read_idle) begin
        stopped_r <= 1'b1;
      end
    end
  end

  assign o_stopped = stopped_r;

  // IDLE
  // The register is loaded from the next cycle's state. A read slot whose
  // vector arrives in that cycle counts as pending whether it fails or not.
  localparam logic [FABRIC_LAT-1:0] POP_EARLY = FABRIC_LAT'((1 << (FABRIC_LAT - 1)) - 1);
  localparam logic [RECORD_LAT-1:0] REC_EARLY = RECORD_LAT'((1 << (RECORD_LAT - 1)) - 1);

  logic idle_r;
  logic idle_nxt;

  assign idle_nxt = vec_empty && !vec_arrives && (pop_r == '0)
                 && ((pop_flight_r & POP_EARLY) == '0) && ((rec_flight_r & REC_EARLY) == '0)
                 && !compare_r[ARRIVE_LAT-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= idle_nxt;
    end
  end

  assign o_idle = idle_r;

  // LOG
  logic     [REG_DATA_W-1:0] log_word;
  reg_req_t                  req_r;

  cmb_fail_log u_log (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (log_clear),
      .i_request    (take_one),
      .i_request_idx(requested_r[REC_IDX_W-1:0]),
      .i_inst       (onehot_index(lowest)),
      .i_tag        (cur.tag),
      .i_bg         (cur.bg),
      .i_write      (rec_arrives),
      .i_entry      (i_rec),
      .o_count      (log_count),
      .i_rd_record  (req_r.addr[LOG_SPAN_W-1:WORD_IDX_W]),
      .i_rd_word    (req_r.addr[WORD_IDX_W-1:0]),
      .o_rd_data    (log_word)
  );

  // REGISTERS
  // Read-only block: a write that hits is refused. A read returns the state of
  // the cycle in which the access is performed.
  logic     hit_records;
  logic     hit_count;
  logic     hit_overflow;
  logic     hit_total;
  reg_rsp_t rsp_nxt;
  reg_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
    end else begin
      req_r <= i_reg_req;
    end
  end

  assign hit_records  = (req_r.addr[REG_ADDR_W-1:LOG_SPAN_W]
                         == REG_LOG_RECORDS[REG_ADDR_W-1:LOG_SPAN_W]);
  assign hit_count = (req_r.addr == REG_LOG_COUNT);
  assign hit_overflow = (req_r.addr == REG_LOG_OVERFLOW);
  assign hit_total = (req_r.addr == REG_LOG_TOTAL);

  always_comb begin
    rsp_nxt = REG_RSP_NONE;
    if (req_r.valid && (hit_records || hit_count || hit_overflow || hit_total)) begin
      rsp_nxt.hit = 1'b1;
      rsp_nxt.err = req_r.write;
      if (hit_records) begin
        rsp_nxt.rdata = log_word;
      end else if (hit_count) begin
        rsp_nxt.rdata = REG_DATA_W'(log_count);
      end else if (hit_overflow) begin
        rsp_nxt.rdata = REG_DATA_W'(overflow_r);
      end else begin
        rsp_nxt.rdata = total_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= REG_RSP_NONE;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_reg_rsp = rsp_r;

  logic unused;
  assign unused = ^{req_r.wdata, i_mode, i_root_slot};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (VEC_DEPTH >= HOLD_WINDOW + 1)
    else
      $error(
          "cmb_collector: %0d vector entries do not cover the hold window of %0d",
          VEC_DEPTH,
          HOLD_WINDOW
      );
    assert (REG_LOG_RECORDS[LOG_SPAN_W-1:0] == '0)
    else $error("cmb_collector: log records are not aligned to their span");
  end

  a_vec_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_push |-> (!vec_full || vec_pop))
  else $error("cmb_collector: fail vector pushed into a full vector FIFO");

  a_vec_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_pop |-> !vec_empty)
  else $error("cmb_collector: pop of an empty vector FIFO");

  a_taken_on_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_empty |-> (taken_r == '0))
  else $error("cmb_collector: requested bits kept without a head vector");

  a_head_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !vec_empty |-> (remaining != '0))
  else $error("cmb_collector: head vector without a pending fail");

  a_one_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(send_r))
  else $error("cmb_collector: more than one record sent in a cycle");

  a_send_pops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (send_r & ~pop_r) == '0 && (send_r == '0 || send_r == pop_r))
  else $error("cmb_collector: record sent without its pop, or with other pops");

  a_pop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop_nxt & taken_r) == '0)
  else $error("cmb_collector: fail requested twice");

  a_requested_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(requested_r) <= LOG_RECORDS)
  else $error("cmb_collector: more than %0d records requested", LOG_RECORDS);

  a_written_follows_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count <= requested_r)
  else $error("cmb_collector: log holds more records than were requested");

  a_stop_mode_never_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_en_r |-> (overflow_r == '0))
  else $error("cmb_collector: overflow counted in stop mode");

  a_transparent_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    transparent_r |-> vec_empty && !vec_push && (pop_nxt == '0) && (requested_r == '0)
      && (overflow_r == '0) && (total_r == '0) && !hold_r)
  else $error("cmb_collector: fail taken, counted or held in a transparent run");

  a_stop_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_hold |-> hold_r)
  else $error("cmb_collector: stop hold not asserted at the fabric");

  a_stopped_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stopped_r && !i_abort) |-> (stop_hold && read_idle))
  else $error("cmb_collector: stopped with the stop hold low or a record in flight");

  a_resume_only_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resume |-> stopped_r)
  else $error("cmb_collector: RESUME reached the collector while not stopped");

  a_resume_nothing_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume_ok |-> (log_count == requested_r))
  else $error("cmb_collector: RESUME clears a record still on its way to the log");

  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_start |-> (vec_empty && read_idle))
  else $error("cmb_collector: pass starts with fails of the last one pending");

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    idle_r |-> (vec_empty && !vec_arrives && read_idle && counted_r == '0))
  else $error("cmb_collector: idle with fails pending");

  // Both counters never fall until the next pass start, so they stay at all ones
  a_log_overflow_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pass_start |=> overflow_r >= $past(
      overflow_r
  ))
  else $error("cmb_collector: LOG_OVERFLOW wrapped");

  a_log_total_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pass_start |=> total_r >= $past(
      total_r
  ))
  else $error("cmb_collector: LOG_TOTAL wrapped");
`endif

endmodule
