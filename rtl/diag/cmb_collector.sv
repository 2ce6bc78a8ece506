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

    // fail vectors from the return tree, and the tag of their slot from wrapper 0
    input logic [NUM_INST-1:0] i_fail_vec,
    input tag_t                i_cmp_tag,
    input bg_t                 i_cmp_bg,

    // wrapper fail FIFOs
    output logic        [NUM_INST-1:0] o_fifo_pop,
    input  fail_entry_t [NUM_INST-1:0] i_fifo_entry,

    // flow control and status
    output logic o_hold,    // straight to the sequencer's hold, no return tree
    output logic o_idle,    // nothing pending anywhere in fail capture
    output logic o_stopped, // STATUS.stopped

    // registers 0x040 to 0x05F and 0x100 to 0x1FF
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp
);

  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned HOLD_WINDOW = RETURN_LAT + 1 + FABRIC_LAT + WRAP_FLAG_LAT;
  localparam int unsigned HOLD_LEVEL = FAIL_FIFO_DEPTH - HOLD_WINDOW;
  localparam int unsigned DRAIN = FABRIC_LAT + WRAP_FLAG_LAT + RETURN_LAT + 1;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);
  localparam int unsigned VEC_CNT_W = $clog2(FAIL_FIFO_DEPTH + 1);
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
  // The tag leaves wrapper 0 with its fail flags and waits out the return tree.
  tag_t tag_pipe_r[RETURN_LAT];
  bg_t  bg_pipe_r [RETURN_LAT];

  always_ff @(posedge i_clk) begin
    tag_pipe_r[0] <= i_cmp_tag;
    bg_pipe_r[0]  <= i_cmp_bg;
    for (int unsigned i = 1; i < RETURN_LAT; i++) begin
      tag_pipe_r[i] <= tag_pipe_r[i-1];
      bg_pipe_r[i]  <= bg_pipe_r[i-1];
    end
  end

  // RUN MODE
  // Stop mode is latched per pass, so a MODE write between runs cannot raise a
  // stop hold while idle.
  logic                 stop_en_r;
  logic [LOG_CNT_W-1:0] stop_at_r;
  logic                 abort_r;
  logic                 aborting;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_en_r <= 1'b0;
      stop_at_r <= '0;
      abort_r   <= 1'b0;
    end else if (i_pass_start) begin
      stop_en_r <= i_mode.stop_en;
      stop_at_r <= LOG_CNT_W'(i_mode.stop_n) + 1'b1;
      abort_r   <= i_abort;
    end else if (i_abort) begin
      abort_r <= 1'b1;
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
  logic                       vec_hold;

  assign vec_in = '{vec: i_fail_vec, tag: tag_pipe_r[RETURN_LAT-1], bg: bg_pipe_r[RETURN_LAT-1]};
  assign vec_arrives = (i_fail_vec != '0);

  cmb_fifo #(
      .DEPTH(FAIL_FIFO_DEPTH),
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

  assign vec_hold = (32'(vec_count) >= HOLD_LEVEL);

  // DECISION
  // One decision per cycle on the oldest pending vector. With the vector FIFO
  // empty that is the arriving vector, which is pushed only if bits of it are
  // left. The wrapper entries are then popped three cycles after their push,
  // which keeps a wrapper failing on every read below its hold level. Bits
  // already requested are masked, so a vector leaves only with its last bit.
  vec_entry_t                 cur;
  logic                       cur_valid;
  logic       [ NUM_INST-1:0] taken_r;
  logic       [LOG_CNT_W-1:0] requested_r;  // records requested since START or RESUME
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

  // RECORD READ
  // The pop reaches the wrapper FIFOs one cycle after the decision, and the
  // head entry of the chosen wrapper is registered for the log write.
  logic        [NUM_INST-1:0] pop_r;
  logic                       read_r;
  logic        [  HITS_W-1:0] counted_r;
  logic        [  INST_W-1:0] read_inst_r;
  tag_t                       read_tag_r;
  bg_t                        read_bg_r;
  fail_entry_t                entry;
  logic                       rec_valid_r;
  fail_rec_t                  rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_r       <= '0;
      read_r      <= 1'b0;
      counted_r   <= '0;
      rec_valid_r <= 1'b0;
    end else begin
      pop_r       <= pop_nxt;
      read_r      <= take_one;
      counted_r   <= (take_all && !aborting) ? ones(remaining) : '0;
      rec_valid_r <= read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_inst_r <= onehot_index(lowest);
    read_tag_r  <= cur.tag;
    read_bg_r   <= cur.bg;
  end

  always_comb begin
    entry = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      if (pop_r[i]) entry = entry | i_fifo_entry[i];
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r <= '{
        inst: read_inst_r,
        addr: entry.addr,
        tag: read_tag_r,
        bg: read_bg_r,
        bits: entry.bits
    };
  end

  assign o_fifo_pop = pop_r;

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

  assign resume_ok    = i_resume && stopped_r && !aborting;
  assign log_clear    = i_pass_start || resume_ok;
  assign overflow_sum = {1'b0, overflow_r} + (OVERFLOW_W + 1)'(counted_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      requested_r <= '0;
      overflow_r  <= '0;
      total_r     <= '0;
    end else begin
      if (log_clear) begin
        requested_r <= '0;
      end else if (take_one) begin
        requested_r <= requested_r + 1'b1;
      end

      if (i_pass_start) begin
        overflow_r <= '0;
      end else if (overflow_sum[OVERFLOW_W]) begin
        overflow_r <= '1;
      end else begin
        overflow_r <= overflow_sum[OVERFLOW_W-1:0];
      end

      if (i_pass_start) begin
        total_r <= '0;
      end else if (rec_valid_r && total_r != '1) begin
        total_r <= total_r + 1'b1;
      end
    end
  end

  // STOP STATUS
  // Stopped waits for the last slot issued before the stop hold to return and
  // for the record reads to land, so RESUME can never clear a record in flight.
  logic [DRAIN_W-1:0] stop_wait_r;
  logic               read_idle;

  assign read_idle = (pop_r == '0) && !rec_valid_r;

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

  // A RESUME or ABORT in flight already counts as leaving the stop, so a
  // RESUME served right behind it is refused.
  assign o_stopped = stopped_r && !i_resume && !aborting;
  assign o_hold    = stop_hold || vec_hold;
  assign o_idle    = vec_empty && read_idle && (counted_r == '0) && (i_fail_vec == '0);

  // LOG
  logic [REG_DATA_W-1:0] log_word;

  cmb_fail_log u_log (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (log_clear),
      .i_write    (rec_valid_r),
      .i_record   (rec_r),
      .o_count    (log_count),
      .i_rd_record(i_reg_req.addr[LOG_SPAN_W-1:WORD_IDX_W]),
      .i_rd_word  (i_reg_req.addr[WORD_IDX_W-1:0]),
      .o_rd_data  (log_word)
  );

  // REGISTERS
  // Read-only block: a write that hits is refused. An accepted RESUME reaches
  // the collector one cycle after its write was served, so the records and
  // LOG_COUNT already read 0 in that cycle, before the clear lands.
  logic hit_records;
  logic hit_count;
  logic hit_overflow;
  logic hit_total;
  logic hit;
  logic log_released;

  assign hit_records  = (i_reg_req.addr[REG_ADDR_W-1:LOG_SPAN_W]
                         == REG_LOG_RECORDS[REG_ADDR_W-1:LOG_SPAN_W]);
  assign hit_count = (i_reg_req.addr == REG_LOG_COUNT);
  assign hit_overflow = (i_reg_req.addr == REG_LOG_OVERFLOW);
  assign hit_total = (i_reg_req.addr == REG_LOG_TOTAL);
  assign hit = i_reg_req.valid && (hit_records || hit_count || hit_overflow || hit_total);
  assign log_released = resume_ok;

  always_comb begin
    o_reg_rsp = REG_RSP_NONE;
    if (hit) begin
      o_reg_rsp.hit = 1'b1;
      o_reg_rsp.err = i_reg_req.write;
      if (hit_records) begin
        o_reg_rsp.rdata = log_released ? '0 : log_word;
      end else if (hit_count) begin
        o_reg_rsp.rdata = log_released ? '0 : REG_DATA_W'(log_count);
      end else if (hit_overflow) begin
        o_reg_rsp.rdata = REG_DATA_W'(overflow_r);
      end else begin
        o_reg_rsp.rdata = total_r;
      end
    end
  end

  logic unused;
  assign unused = ^{i_reg_req.wdata, i_mode};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (FAIL_FIFO_DEPTH >= HOLD_WINDOW + 1)
    else
      $error(
          "cmb_collector: %0d vector entries do not cover the hold window of %0d",
          FAIL_FIFO_DEPTH,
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

  a_one_record_per_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> $onehot(pop_r))
  else $error("cmb_collector: record read pops other than one wrapper FIFO");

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

  a_stopped_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stopped_r && !i_abort) |-> (stop_hold && read_idle))
  else $error("cmb_collector: stopped with the stop hold low or a record in flight");

  a_resume_only_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resume |-> stopped_r)
  else $error("cmb_collector: RESUME reached the collector while not stopped");

  a_resume_empties_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_released |=> (log_count == '0))
  else $error("cmb_collector: log holds records in the cycle after RESUME");

  a_resume_nothing_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume_ok |-> (log_count == requested_r))
  else $error("cmb_collector: RESUME clears a record still on its way to the log");

  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_start |-> (vec_empty && read_idle))
  else $error("cmb_collector: pass starts with fails of the last one pending");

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
