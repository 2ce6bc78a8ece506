// Fuse programming: segment append from the chain with read-back, and repair of a partial word.
module cmb_fuse_prog
  import cmb_pkg::*;
  import cmb_fuse_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    // command, after a scan that found the image blank or good (PROGRAM), or
    // a partial header or commit word at i_position (RECOVER)
    input  logic                          i_start,
    input  logic                          i_recover,
    input  logic                          i_commit,    // RECOVER completes a commit word
    input  logic         [FUSE_POS_W-1:0] i_position,  // image end for PROGRAM
    input  logic         [   RETRY_W-1:0] i_retry,     // extra pulses per bit
    output logic                          o_done,      // one cycle
    output fuse_result_e                  o_result,    // valid with o_done

    // PROGRAM source
    input  logic         [NUM_INST-1:0] i_qualify,
    output logic                        o_capture,
    output logic                        o_open,
    output logic                        o_go,
    output logic         [  INST_W-1:0] o_target,
    input  logic                        i_at,
    input  repair_word_t                i_word,       // collected segment, valid with i_at
    output logic                        o_close,
    input  logic                        i_closed,
    output logic                        o_open_nxt,   // chain requests of the next cycle
    output logic                        o_go_nxt,
    output logic                        o_close_nxt,
    output logic         [  INST_W-1:0] o_target_nxt,

    // port
    output logic                         o_req_valid,
    input  logic                         i_req_ready,
    output logic                         o_req_pgm,
    output logic       [FUSE_ADDR_W-1:0] o_req_addr,
    output logic       [ FUSE_BIT_W-1:0] o_req_bit,
    input  logic                         i_rd_valid,
    input  fuse_read_t                   i_rd,
    input  logic                         i_pgm_done
);

  typedef enum logic [4:0] {
    PROG_IDLE,
    PROG_SIZE,        // room for the segment
    PROG_PROBE_REQ,   // the append position decides the void rule
    PROG_PROBE_WAIT,
    PROG_CAPTURE,     // chain loaded from the analyses
    PROG_OPEN,
    PROG_GO,
    PROG_ROTATE,      // next qualifying segment on its way to the controller
    PROG_CLOSE,       // rest of the rotation
    PROG_WORD,        // target of the next word
    PROG_READ_REQ,    // word as found
    PROG_READ_WAIT,
    PROG_PULSE_REQ,
    PROG_PULSE_WAIT,
    PROG_CHECK_REQ,   // read-back
    PROG_CHECK_WAIT,
    PROG_DONE
  } prog_state_e;

  localparam int unsigned RECORD_LEN = 4;
  localparam logic [FUSE_POS_W:0] ARRAY_WORDS = (FUSE_POS_W + 1)'(FUSE_WORDS);

  prog_state_e                    state_r;
  prog_state_e                    state_nxt;
  logic                           recover_r;
  logic                           commit_only_r;  // RECOVER of a commit word
  logic         [ FUSE_POS_W-1:0] pos_r;
  logic         [ FUSE_POS_W-1:0] pos_nxt;
  logic         [ FUSE_LEN_W-1:0] len_r;
  logic         [ FUSE_LEN_W-1:0] len_nxt;
  logic         [ FUSE_LEN_W-1:0] index_r;  // word of the segment
  logic         [ FUSE_LEN_W-1:0] index_nxt;
  logic                           void_r;  // the current word is burnt to all ones
  logic                           void_nxt;
  logic         [   NUM_INST-1:0] remain_r;  // instances still without a record
  logic         [   NUM_INST-1:0] remain_nxt;
  logic         [     INST_W-1:0] inst_r;
  logic         [     INST_W-1:0] inst_nxt;
  logic         [FUSE_DATA_W-1:0] crc_r;
  logic         [FUSE_DATA_W-1:0] crc_nxt;
  logic         [FUSE_DATA_W-1:0] data_r;  // target data bits
  logic         [FUSE_DATA_W-1:0] data_nxt;
  logic         [FUSE_WORD_W-1:0] target_r;  // target codeword
  logic         [FUSE_WORD_W-1:0] target_nxt;
  logic         [FUSE_WORD_W-1:0] stray_r;  // bit the blank word had outside its target
  logic         [FUSE_WORD_W-1:0] stray_nxt;
  logic         [FUSE_WORD_W-1:0] to_pulse_r;  // target bits still to pulse
  logic         [FUSE_WORD_W-1:0] to_pulse_nxt;
  logic         [ FUSE_BIT_W-1:0] pulse_bit;
  logic         [    RETRY_W-1:0] round_r;
  logic         [    RETRY_W-1:0] round_nxt;
  fuse_result_e                   result_r;
  fuse_result_e                   result_nxt;
  logic                           open_r;  // rotation open
  logic                           open_nxt;
  logic                           finish_r;  // the command ends once the rotation is closed
  logic                           finish_nxt;
  repair_word_t                   word_r;  // collected word of the current record

  // Chain requests, registered
  logic                           capture_set;
  logic                           open_set;
  logic                           go_set;
  logic                           close_set;
  logic                           capture_r;
  logic                           open_pulse_r;
  logic                           go_r;
  logic                           close_r;
  logic         [     INST_W-1:0] go_target_r;

  // SEGMENT SIZE
  logic         [            6:0] qualify_count;
  logic         [ FUSE_LEN_W-1:0] seg_len;
  logic         [   FUSE_POS_W:0] seg_end;
  logic         [   FUSE_POS_W:0] seg_end_shifted;

  assign qualify_count = count_set(64'(i_qualify));
  assign seg_len = FUSE_LEN_W'(RECORD_LEN * int'(qualify_count) + 3);

  // Registered off the start path. The qualifying set is stable through the
  // scan that comes before every PROGRAM.
  logic [FUSE_LEN_W-1:0] seg_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_len_r <= '0;
    end else begin
      seg_len_r <= seg_len;
    end
  end

  assign seg_end = (FUSE_POS_W + 1)'(pos_r) + (FUSE_POS_W + 1)'(len_r);
  assign seg_end_shifted = seg_end + 1'b1;

  // WORD TARGETS
  logic [FUSE_DATA_W-1:0] header_data;
  logic [FUSE_WORD_W-1:0] header_word;
  logic [            1:0] record_part;
  logic [     INST_W-1:0] next_inst;
  logic                   record_word;
  logic                   crc_word;
  logic                   last_word;
  logic                   next_record;  // the word after this one starts a record
  logic                   next_crc;

  assign header_data = fuse_header(len_r);
  assign header_word = fuse_encode(header_data);
  assign record_part = index_r[1:0] - 2'd1;
  assign next_inst = INST_W'(lowest_set(64'(remain_r)));
  assign record_word = (index_r != '0) && (index_r < len_r - FUSE_LEN_W'(2));
  assign crc_word = (index_r == len_r - FUSE_LEN_W'(2));
  assign last_word = (index_r == len_r - FUSE_LEN_W'(1));
  assign next_record = (index_r[1:0] == 2'd0) && (index_r < len_r - FUSE_LEN_W'(3));
  assign next_crc = (index_r == len_r - FUSE_LEN_W'(3));

  always_comb begin
    if (commit_only_r) begin
      data_nxt = FUSE_COMMIT;
    end else if (index_r == '0) begin
      data_nxt = header_data;
    end else if (record_word) begin
      unique case (record_part)
        2'd0:    data_nxt = FUSE_DATA_W'(inst_r);
        2'd1:    data_nxt = word_r[FUSE_DATA_W-1:0];
        2'd2:    data_nxt = word_r[2*FUSE_DATA_W-1:FUSE_DATA_W];
        default: data_nxt = FUSE_DATA_W'(word_r[REPAIR_W-1:2*FUSE_DATA_W]);
      endcase
    end else if (crc_word) begin
      data_nxt = ~crc_r;
    end else begin
      data_nxt = FUSE_COMMIT;
    end
  end

  assign pulse_bit = FUSE_BIT_W'(lowest_set(64'(to_pulse_r)));

  // READ-BACK
  // A word passes once it decodes to its data with every target bit set. A
  // void burn is pulsed again until every bit is set, and once the pulses are
  // used up it still passes if the word reads void, because the load skips it.
  logic pass;
  logic may_repulse;
  logic outside;
  logic void_left;

  assign outside = |(i_rd.raw & ~target_r & ~stray_r);
  assign pass = void_r ? (&i_rd.raw)
              : (!i_rd.uncorrectable && (i_rd.data == data_r)
                 && ((i_rd.raw & target_r) == target_r));
  assign may_repulse = (round_r < i_retry) && (void_r || !outside);
  assign void_left = void_r && i_rd.void_word;

  logic [FUSE_WORD_W-1:0] read_outside;
  assign read_outside = i_rd.raw & ~target_r;

  // SEQUENCE
  always_comb begin
    state_nxt    = state_r;
    pos_nxt      = pos_r;
    len_nxt      = len_r;
    index_nxt    = index_r;
    void_nxt     = void_r;
    remain_nxt   = remain_r;
    inst_nxt     = inst_r;
    crc_nxt      = crc_r;
    target_nxt   = target_r;
    stray_nxt    = stray_r;
    to_pulse_nxt = to_pulse_r;
    round_nxt    = round_r;
    result_nxt   = result_r;
    open_nxt     = open_r;
    finish_nxt   = finish_r;
    capture_set  = 1'b0;
    open_set     = 1'b0;
    go_set       = 1'b0;
    close_set    = 1'b0;

    unique case (state_r)
      PROG_IDLE: begin
        if (i_start) begin
          pos_nxt = i_position;
          len_nxt = seg_len_r;
          index_nxt = '0;
          remain_nxt = i_qualify;
          void_nxt = i_recover && !i_commit;
          if (i_recover) begin
            state_nxt = PROG_WORD;
          end else if (i_qualify == '0) begin
            result_nxt = FUSE_RES_NOTHING;
            state_nxt  = PROG_DONE;
          end else begin
            state_nxt = PROG_SIZE;
          end
        end
      end

      PROG_SIZE: begin
        if (seg_end > ARRAY_WORDS) begin
          result_nxt = FUSE_RES_NO_ROOM;
          state_nxt  = PROG_DONE;
        end else begin
          state_nxt = PROG_PROBE_REQ;
        end
      end

      PROG_PROBE_REQ: begin
        if (i_req_ready) state_nxt = PROG_PROBE_WAIT;
      end

      // A set bit outside the header value voids the append position first.
      PROG_PROBE_WAIT: begin
        if (i_rd_valid) begin
          if (!i_rd.blank) begin
            result_nxt = FUSE_RES_VERIFY;
            state_nxt  = PROG_DONE;
          end else if (|(i_rd.raw & ~header_word)) begin
            if (seg_end_shifted > ARRAY_WORDS) begin
              result_nxt = FUSE_RES_NO_ROOM;
              state_nxt  = PROG_DONE;
            end else begin
              void_nxt  = 1'b1;
              state_nxt = PROG_CAPTURE;
            end
          end else begin
            state_nxt = PROG_CAPTURE;
          end
        end
      end

      // The checks of the append position have passed, and nothing is written yet.
      PROG_CAPTURE: begin
        capture_set = 1'b1;
        state_nxt   = PROG_WORD;
      end

      PROG_OPEN: begin
        open_set  = 1'b1;
        open_nxt  = 1'b1;
        state_nxt = PROG_GO;
      end

      PROG_GO: begin
        go_set     = 1'b1;
        inst_nxt   = next_inst;
        remain_nxt = remain_r & ~(NUM_INST'(1) << next_inst);
        state_nxt  = PROG_ROTATE;
      end

      PROG_ROTATE: begin
        if (i_at) state_nxt = PROG_WORD;
      end

      PROG_CLOSE: begin
        if (i_closed) begin
          open_nxt  = 1'b0;
          state_nxt = finish_r ? PROG_DONE : PROG_WORD;
        end
      end

      PROG_WORD: begin
        target_nxt = void_r ? FUSE_ALL_ONES : fuse_encode(data_nxt);
        if (!void_r && (index_r == '0)) begin
          crc_nxt = crc32c_step(CRC_INIT, data_nxt);
        end else if (!void_r && record_word) begin
          crc_nxt = crc32c_step(crc_r, data_nxt);
        end
        state_nxt = PROG_READ_REQ;
      end

      PROG_READ_REQ: begin
        if (i_req_ready) state_nxt = PROG_READ_WAIT;
      end

      // A word that is not blank is written only by a void burn or to
      // complete a commit word.
      PROG_READ_WAIT: begin
        if (i_rd_valid) begin
          stray_nxt = void_r ? '0 : read_outside;
          to_pulse_nxt = target_r & ~i_rd.raw;
          round_nxt = '0;
          if (!void_r && !commit_only_r && !i_rd.blank) begin
            result_nxt = FUSE_RES_VERIFY;
            state_nxt  = PROG_DONE;
          end else if (commit_only_r && !at_most_one(64'(read_outside))) begin
            result_nxt = FUSE_RES_VERIFY;
            state_nxt  = PROG_DONE;
          end else if ((target_r & ~i_rd.raw) != '0) begin
            state_nxt = PROG_PULSE_REQ;
          end else begin
            state_nxt = PROG_CHECK_REQ;
          end
        end
      end

      PROG_PULSE_REQ: begin
        if (i_req_ready) begin
          to_pulse_nxt[pulse_bit] = 1'b0;
          state_nxt               = PROG_PULSE_WAIT;
        end
      end

      PROG_PULSE_WAIT: begin
        if (i_pgm_done) state_nxt = (to_pulse_r != '0) ? PROG_PULSE_REQ : PROG_CHECK_REQ;
      end

      PROG_CHECK_REQ: begin
        if (i_req_ready) state_nxt = PROG_CHECK_WAIT;
      end

      PROG_CHECK_WAIT: begin
        if (i_rd_valid) begin
          if (pass && recover_r) begin
            result_nxt = FUSE_RES_OK;
            state_nxt  = PROG_DONE;
          end else if (pass && void_r) begin
            // Void burn of the append position done, the segment follows.
            void_nxt  = 1'b0;
            pos_nxt   = pos_r + 1'b1;
            state_nxt = PROG_WORD;
          end else if (pass && last_word) begin
            result_nxt = FUSE_RES_OK;
            state_nxt  = PROG_DONE;
          end else if (pass) begin
            index_nxt = index_r + 1'b1;
            pos_nxt   = pos_r + 1'b1;
            if (index_r == '0) begin
              state_nxt = PROG_OPEN;
            end else if (next_record) begin
              go_set     = 1'b1;
              inst_nxt   = next_inst;
              remain_nxt = remain_r & ~(NUM_INST'(1) << next_inst);
              state_nxt  = PROG_ROTATE;
            end else if (next_crc) begin
              close_set  = 1'b1;
              finish_nxt = 1'b0;
              state_nxt  = PROG_CLOSE;
            end else begin
              state_nxt = PROG_WORD;
            end
          end else if (may_repulse) begin
            round_nxt = round_r + 1'b1;
            to_pulse_nxt = target_r & ~i_rd.raw;
            state_nxt = ((target_r & ~i_rd.raw) != '0) ? PROG_PULSE_REQ : PROG_CHECK_REQ;
          end else if (void_left && recover_r) begin
            result_nxt = FUSE_RES_OK;
            state_nxt  = PROG_DONE;
          end else if (void_left) begin
            void_nxt  = 1'b0;
            pos_nxt   = pos_r + 1'b1;
            state_nxt = PROG_WORD;
          end else begin
            result_nxt = FUSE_RES_VERIFY;
            state_nxt  = PROG_DONE;
          end
        end
      end

      PROG_DONE: state_nxt = PROG_IDLE;

      default: state_nxt = PROG_IDLE;
    endcase

    // A verify failure inside the rotation lets it complete first.
    if ((state_nxt == PROG_DONE) && open_r && (state_r != PROG_CLOSE)) begin
      close_set  = 1'b1;
      finish_nxt = 1'b1;
      state_nxt  = PROG_CLOSE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= PROG_IDLE;
      recover_r     <= 1'b0;
      commit_only_r <= 1'b0;
      pos_r         <= '0;
      len_r         <= '0;
      index_r       <= '0;
      void_r        <= 1'b0;
      remain_r      <= '0;
      inst_r        <= '0;
      crc_r         <= '0;
      data_r        <= '0;
      target_r      <= '0;
      stray_r       <= '0;
      to_pulse_r    <= '0;
      round_r       <= '0;
      result_r      <= FUSE_RES_NONE;
      open_r        <= 1'b0;
      finish_r      <= 1'b0;
      word_r        <= '0;
      capture_r     <= 1'b0;
      open_pulse_r  <= 1'b0;
      go_r          <= 1'b0;
      close_r       <= 1'b0;
      go_target_r   <= '0;
    end else begin
      state_r      <= state_nxt;
      pos_r        <= pos_nxt;
      len_r        <= len_nxt;
      index_r      <= index_nxt;
      void_r       <= void_nxt;
      remain_r     <= remain_nxt;
      inst_r       <= inst_nxt;
      crc_r        <= crc_nxt;
      target_r     <= target_nxt;
      stray_r      <= stray_nxt;
      to_pulse_r   <= to_pulse_nxt;
      round_r      <= round_nxt;
      result_r     <= result_nxt;
      open_r       <= open_nxt;
      finish_r     <= finish_nxt;
      capture_r    <= capture_set;
      open_pulse_r <= open_set;
      go_r         <= go_set;
      close_r      <= close_set;
      if (go_set) go_target_r <= next_inst;
      if (state_r == PROG_ROTATE && i_at) word_r <= i_word;
      if (state_r == PROG_WORD) data_r <= data_nxt;
      if (state_r == PROG_IDLE && i_start) begin
        recover_r <= i_recover;
        commit_only_r <= i_recover && i_commit;
      end
    end
  end

  // OUTPUTS
  logic reading;
  assign reading = (state_r == PROG_PROBE_REQ) || (state_r == PROG_READ_REQ)
                || (state_r == PROG_CHECK_REQ);

  assign o_req_valid = reading || (state_r == PROG_PULSE_REQ);
  assign o_req_pgm = (state_r == PROG_PULSE_REQ);
  assign o_req_addr = pos_r[FUSE_ADDR_W-1:0];
  assign o_req_bit = pulse_bit;
  assign o_done = (state_r == PROG_DONE);
  assign o_result = result_r;
  assign o_capture = capture_r;
  assign o_open = open_pulse_r;
  assign o_go = go_r;
  assign o_target = go_target_r;
  assign o_close = close_r;
  assign o_open_nxt = open_set;
  assign o_go_nxt = go_set;
  assign o_close_nxt = close_set;
  assign o_target_nxt = go_set ? next_inst : go_target_r;

  logic unused;
  assign unused = ^{i_rd.corrected, qualify_count[6]};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Blank state of the word being programmed, as first read
  logic found_blank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_blank_r <= 1'b0;
    end else if (state_r == PROG_READ_WAIT && i_rd_valid) begin
      found_blank_r <= i_rd.blank;
    end
  end

  a_length_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !i_recover |-> seg_len_r == seg_len);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == PROG_IDLE);

  a_no_write_of_used_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && o_req_pgm |-> found_blank_r || void_r || commit_only_r);

  a_pulse_in_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && o_req_pgm |-> target_r[o_req_bit]);

  a_write_in_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> pos_r < FUSE_END);

  a_rounds_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_r <= i_retry || state_r == PROG_IDLE);

  // Rotation handshake
  logic              moving_r;  // go or close sent, answer not yet seen
  logic              went_r;  // a go was sent in this rotation
  logic [INST_W-1:0] last_target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moving_r      <= 1'b0;
      went_r        <= 1'b0;
      last_target_r <= '0;
    end else begin
      if (o_go || o_close) moving_r <= 1'b1;
      else if (i_at || i_closed) moving_r <= 1'b0;
      if (o_open) went_r <= 1'b0;
      else if (o_go) went_r <= 1'b1;
      if (o_go) last_target_r <= o_target;
    end
  end

  a_capture_in_program :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture |-> !recover_r && !open_r);

  a_open_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |-> !moving_r && $past(!open_r));

  a_go_in_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go |-> open_r && !moving_r && !o_open);

  a_close_in_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close |-> open_r && !moving_r && !o_open && !o_go);

  a_go_qualifies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go |-> 32'(o_target) < NUM_INST && ((64'(i_qualify) >> o_target) & 64'd1) != '0);

  a_targets_ascend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go && went_r |-> o_target > last_target_r);

  a_at_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_at |-> state_r == PROG_ROTATE);

  a_closed_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_closed |-> state_r == PROG_CLOSE);

  a_no_port_while_moving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moving_r |-> !o_req_valid);

  a_every_record_collected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close && !finish_r |-> remain_r == '0);

  a_done_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !open_r);

  a_commit_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PROG_WORD && !void_r && last_word |-> recover_r == 1'b0 && remain_r == '0);
`endif

endmodule
