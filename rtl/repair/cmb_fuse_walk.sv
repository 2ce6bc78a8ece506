// Fuse image walk, one attempt, streaming the records of each segment into the chain.
module cmb_fuse_walk
  import cmb_pkg::*;
  import cmb_fuse_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    // attempt
    input  logic       i_start,
    input  logic       i_stage,  // stream committed segments into the chain
    output logic       o_done,   // one cycle, o_scan holds until the next start
    output fuse_scan_t o_scan,

    // word reads
    output logic                         o_req_valid,
    input  logic                         i_req_ready,
    output logic       [FUSE_ADDR_W-1:0] o_req_addr,
    input  logic                         i_rd_valid,
    input  fuse_read_t                   i_rd,

    // chain rotation
    output logic                      o_open,
    output logic                      o_go,
    output logic         [INST_W-1:0] o_target,
    output repair_word_t              o_word,
    input  logic                      i_at,
    output logic                      o_close,
    input  logic                      i_closed,

    // chain requests of the next cycle, for the fuse controller's flops
    output logic              o_open_nxt,
    output logic              o_go_nxt,
    output logic              o_close_nxt,
    output logic [INST_W-1:0] o_target_nxt
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_REQ,
    WALK_WAIT,
    WALK_ROTATE,  // record on its way to its chain segment
    WALK_CLOSE    // rest of the rotation
  } walk_state_e;

  // Kind of the word being read. The commit word of a segment is read right
  // after its header, so the body is read only when it was committed.
  typedef enum logic [1:0] {
    POS_HEADER,
    POS_COMMIT,
    POS_BODY,
    POS_TAIL
  } pos_kind_e;

  localparam logic [FUSE_POS_W-1:0] LAST_WORD = FUSE_POS_W'(FUSE_WORDS - 1);

  // Spare enables allowed per instance, rows in the low bits
  function automatic logic [MAX_INST-1:0][SPARE_W-1:0] spare_allowed();
    logic [MAX_INST-1:0][SPARE_W-1:0] allowed;
    allowed = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) begin
        allowed[i][k] = k < int'(cmb_cfg_pkg::INST[i].spare_rows);
      end
      for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) begin
        allowed[i][MAX_SPARE_ROWS+k] = k < int'(cmb_cfg_pkg::INST[i].spare_cols);
      end
    end
    return allowed;
  endfunction

  localparam logic [MAX_INST-1:0][SPARE_W-1:0] SPARE_ALLOWED = spare_allowed();

  function automatic logic [SPARE_W-1:0] spare_enables(input repair_word_t word);
    logic [SPARE_W-1:0] enables;
    for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) enables[k] = word.rows[k].en;
    for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) enables[MAX_SPARE_ROWS+k] = word.cols[k].en;
    return enables;
  endfunction

  walk_state_e                     state_r;
  walk_state_e                     state_nxt;
  pos_kind_e                       kind_r;
  pos_kind_e                       kind_nxt;
  logic                            stage_r;
  logic         [  FUSE_POS_W-1:0] pos_r;  // word being read
  logic         [  FUSE_POS_W-1:0] pos_nxt;
  logic         [  FUSE_POS_W-1:0] header_r;  // header position of the current segment
  logic         [  FUSE_POS_W-1:0] header_nxt;
  logic         [  FUSE_POS_W-1:0] seg_end_r;  // header position plus length
  logic         [  FUSE_POS_W-1:0] seg_end_nxt;
  logic         [  FUSE_POS_W-1:0] crc_pos_r;
  logic         [  FUSE_POS_W-1:0] crc_pos_nxt;
  logic         [  FUSE_LEN_W-1:0] len_r;
  logic         [  FUSE_LEN_W-1:0] len_nxt;
  logic                            half_r;  // commit word partly burnt
  logic                            half_nxt;
  logic                            partial_r;  // tail after a word that RECOVER can repair
  logic                            partial_nxt;
  logic                            partial_commit_r;
  logic                            partial_commit_nxt;
  logic         [  FUSE_POS_W-1:0] recover_pos_r;
  logic         [  FUSE_POS_W-1:0] recover_pos_nxt;
  logic         [ FUSE_DATA_W-1:0] crc_r;
  logic         [ FUSE_DATA_W-1:0] crc_nxt;
  logic         [      INST_W-1:0] inst_r;
  logic         [      INST_W-1:0] inst_nxt;
  logic         [ FUSE_DATA_W-1:0] word1_r;
  logic         [ FUSE_DATA_W-1:0] word1_nxt;
  logic         [ FUSE_DATA_W-1:0] word2_r;
  logic         [ FUSE_DATA_W-1:0] word2_nxt;
  logic                            any_segment_r;
  logic                            any_segment_nxt;
  logic                            void_seen_r;
  logic                            void_seen_nxt;
  logic                            cut_seen_r;
  logic                            cut_seen_nxt;
  logic         [FUSE_COUNT_W-1:0] segments_r;
  logic         [FUSE_COUNT_W-1:0] segments_nxt;
  logic         [FUSE_COUNT_W-1:0] records_r;
  logic         [FUSE_COUNT_W-1:0] records_nxt;
  logic                            any_record_r;  // a record of this segment was read
  logic                            any_record_nxt;
  logic                            open_r;  // rotation open
  logic                            open_nxt;
  logic                            finish_r;  // the walk ends once the rotation is closed
  logic                            finish_nxt;
  fuse_scan_t                      scan_r;
  fuse_scan_t                      scan_nxt;
  logic                            done_r;
  logic                            done;
  logic                            stop;
  logic                            fail;
  logic                            fail_partial;
  logic                            segment_end;
  logic                            read_now;

  // Chain requests, registered
  logic                            open_set;
  logic                            go_set;
  logic                            close_set;
  logic                            open_pulse_r;
  logic                            go_r;
  logic                            close_r;
  logic         [      INST_W-1:0] target_r;
  repair_word_t                    word_r;

  // WORD CHECKS
  logic         [    FUSE_POS_W:0] header_sum;
  logic         [  FUSE_LEN_W-1:0] header_len;
  logic         [ FUSE_DATA_W-1:0] header_expected;  // tag and length check of header_len
  logic                            header_ok;
  logic                            commit_ok;
  logic         [             1:0] part;
  repair_word_t                    record;
  logic         [     SPARE_W-1:0] spare_en;
  logic                            spare_bad;
  logic                            inst_bad;
  logic                            order_bad;
  logic                            crc_bad;

  assign header_len = i_rd.data[FUSE_LEN_W-1:0];
  assign header_sum = (FUSE_POS_W + 1)'(header_r) + (FUSE_POS_W + 1)'(header_len);
  assign header_expected = fuse_header(header_len);
  assign header_ok = !i_rd.uncorrectable
                  && (i_rd.data == header_expected)
                  && (header_len >= SEGMENT_LEN_MIN)
                  && (header_len[1:0] == 2'b11)
                  && (header_sum <= (FUSE_POS_W + 1)'(FUSE_WORDS));
  assign commit_ok = !i_rd.uncorrectable && (i_rd.data == FUSE_COMMIT);

  // A commit word cut while it was burnt has no set bit outside its value,
  // apart from one stray bit that the blank word may have had.
  logic [FUSE_WORD_W-1:0] commit_outside;
  logic                   commit_partial;

  assign commit_outside = i_rd.raw & ~FUSE_COMMIT_WORD;
  assign commit_partial = at_most_one(64'(commit_outside));

  // Record word m of the body: word 0 is the instance, words 1 to 3 the repair word.
  assign part = pos_r[1:0] - header_r[1:0] - 2'd1;
  assign record = repair_word_t'({i_rd.data[REPAIR_W-2*FUSE_DATA_W-1:0], word2_r, word1_r});
  assign spare_en = spare_enables(record);
  assign spare_bad = |(spare_en & ~SPARE_ALLOWED[inst_r]);
  assign inst_bad = i_rd.data >= FUSE_DATA_W'(NUM_INST);
  assign crc_bad = i_rd.data != ~crc_r;

  // Records of a segment must follow the order in which chain segments pass
  // the controller, so an instance at or below the one before is corrupt.
  assign order_bad = any_record_r && (i_rd.data[INST_W-1:0] <= inst_r);

  // SCAN COUNTS
  // Both hold at all ones, which the 256-word array cannot reach (at most 36
  // segments and 63 records).
  logic [FUSE_COUNT_W:0] records_sum;

  assign records_sum = {1'b0, records_r} + (FUSE_COUNT_W + 1)'(len_r[FUSE_LEN_W-1:2]);

  // WALK
  always_comb begin
    state_nxt          = state_r;
    kind_nxt           = kind_r;
    pos_nxt            = pos_r;
    header_nxt         = header_r;
    seg_end_nxt        = seg_end_r;
    crc_pos_nxt        = crc_pos_r;
    len_nxt            = len_r;
    half_nxt           = half_r;
    partial_nxt        = partial_r;
    partial_commit_nxt = partial_commit_r;
    recover_pos_nxt    = recover_pos_r;
    crc_nxt            = crc_r;
    inst_nxt           = inst_r;
    word1_nxt          = word1_r;
    word2_nxt          = word2_r;
    any_segment_nxt    = any_segment_r;
    void_seen_nxt      = void_seen_r;
    cut_seen_nxt       = cut_seen_r;
    segments_nxt       = segments_r;
    records_nxt        = records_r;
    any_record_nxt     = any_record_r;
    open_nxt           = open_r;
    finish_nxt         = finish_r;
    stop               = 1'b0;
    fail               = 1'b0;
    fail_partial       = 1'b0;
    segment_end        = 1'b0;
    done               = 1'b0;
    open_set           = 1'b0;
    go_set             = 1'b0;
    close_set          = 1'b0;

    unique case (state_r)
      WALK_IDLE: begin
        if (i_start) begin
          state_nxt          = WALK_REQ;
          kind_nxt           = POS_HEADER;
          pos_nxt            = '0;
          header_nxt         = '0;
          partial_nxt        = 1'b0;
          partial_commit_nxt = 1'b0;
          recover_pos_nxt    = '0;
          any_segment_nxt    = 1'b0;
          void_seen_nxt      = 1'b0;
          cut_seen_nxt       = 1'b0;
          segments_nxt       = '0;
          records_nxt        = '0;
        end
      end

      WALK_REQ: ;

      WALK_WAIT: begin
        if (i_rd_valid) begin
          state_nxt = WALK_REQ;
          unique case (kind_r)
            // Header position: end of image, void word, header or failure
            POS_HEADER: begin
              if (i_rd.blank) begin
                kind_nxt = POS_TAIL;
                pos_nxt  = pos_r + 1'b1;
                stop     = (pos_r == LAST_WORD);
              end else if (i_rd.void_word) begin
                void_seen_nxt = 1'b1;
                header_nxt    = header_r + 1'b1;
                pos_nxt       = pos_r + 1'b1;
                stop          = (pos_r == LAST_WORD);
                fail          = (pos_r == LAST_WORD) && !any_segment_r;
              end else if (header_ok) begin
                any_segment_nxt = 1'b1;
                any_record_nxt  = 1'b0;
                kind_nxt        = POS_COMMIT;
                len_nxt         = header_len;
                seg_end_nxt     = header_sum[FUSE_POS_W-1:0];
                crc_pos_nxt     = header_sum[FUSE_POS_W-1:0] - FUSE_POS_W'(2);
                pos_nxt         = header_sum[FUSE_POS_W-1:0] - FUSE_POS_W'(1);
                crc_nxt         = crc32c_step(CRC_INIT, i_rd.data);
              end else begin
                // The rest must be blank for the failure to count as a partial header.
                kind_nxt        = POS_TAIL;
                partial_nxt     = 1'b1;
                recover_pos_nxt = pos_r;
                pos_nxt         = pos_r + 1'b1;
                stop            = (pos_r == LAST_WORD);
                fail            = (pos_r == LAST_WORD);
                fail_partial    = (pos_r == LAST_WORD);
              end
            end

            // A segment cut before its commit word is skipped unread, because
            // its body may hold any data, the commit constant included. A
            // partial commit word is walked like a good one, so that RECOVER
            // knows whether the rest of the segment checks out.
            POS_COMMIT: begin
              half_nxt = !i_rd.blank && !commit_ok;
              if (i_rd.blank) begin
                cut_seen_nxt = 1'b1;
                header_nxt   = seg_end_r;
                kind_nxt     = POS_HEADER;
                pos_nxt      = seg_end_r;
                stop         = (seg_end_r == FUSE_END);
              end else begin
                kind_nxt = POS_BODY;
                pos_nxt  = header_r + 1'b1;
                if (!commit_ok && !commit_partial) begin
                  stop = 1'b1;
                  fail = 1'b1;
                end
              end

              // Only a committed segment can end up applied, so only it is streamed.
              if (stage_r && commit_ok) begin
                open_set = 1'b1;
                open_nxt = 1'b1;
              end
            end

            // Records and CRC of a committed segment
            POS_BODY: begin
              if (i_rd.uncorrectable) begin
                fail = 1'b1;
              end else if (pos_r == crc_pos_r) begin
                fail = crc_bad;
              end else begin
                crc_nxt = crc32c_step(crc_r, i_rd.data);
                unique case (part)
                  2'd0: begin
                    fail           = inst_bad || order_bad;
                    inst_nxt       = i_rd.data[INST_W-1:0];
                    any_record_nxt = 1'b1;
                  end
                  2'd1: word1_nxt = i_rd.data;
                  2'd2: word2_nxt = i_rd.data;
                  default: begin
                    fail   = spare_bad;
                    go_set = open_r && !spare_bad;
                  end
                endcase
              end

              if (fail) begin
                stop = 1'b1;
              end else if (pos_r == crc_pos_r && half_r) begin
                kind_nxt = POS_TAIL;
                partial_nxt = 1'b1;
                partial_commit_nxt = 1'b1;
                recover_pos_nxt = seg_end_r - 1'b1;
                pos_nxt = seg_end_r;
                stop = (seg_end_r == FUSE_END);
                fail = (seg_end_r == FUSE_END);
                fail_partial = (seg_end_r == FUSE_END);
              end else if (pos_r == crc_pos_r) begin
                header_nxt  = seg_end_r;
                kind_nxt    = POS_HEADER;
                pos_nxt     = seg_end_r;
                stop        = (seg_end_r == FUSE_END);
                segment_end = 1'b1;
                if (segments_r != '1) begin
                  segments_nxt = segments_r + 1'b1;
                end
                records_nxt = records_sum[FUSE_COUNT_W] ? '1 : records_sum[FUSE_COUNT_W-1:0];
              end else begin
                pos_nxt = pos_r + 1'b1;
              end
            end

            // Words after the image end, or after a word that RECOVER can repair
            default: begin
              pos_nxt = pos_r + 1'b1;
              if (!i_rd.blank) begin
                stop = 1'b1;
                fail = 1'b1;
              end else if (pos_r == LAST_WORD) begin
                stop         = 1'b1;
                fail         = partial_r;
                fail_partial = partial_r;
              end
            end
          endcase

          // An open rotation always completes, also after a failed check.
          if (open_r && (stop || segment_end)) begin
            close_set  = 1'b1;
            finish_nxt = stop;
            state_nxt  = WALK_CLOSE;
          end else if (stop) begin
            done      = 1'b1;
            state_nxt = WALK_IDLE;
          end else if (go_set) begin
            state_nxt = WALK_ROTATE;
          end
        end
      end

      WALK_ROTATE: begin
        if (i_at) state_nxt = WALK_REQ;
      end

      WALK_CLOSE: begin
        if (i_closed) begin
          open_nxt = 1'b0;
          if (finish_r) begin
            done      = 1'b1;
            state_nxt = WALK_IDLE;
          end else begin
            state_nxt = WALK_REQ;
          end
        end
      end

      default: state_nxt = WALK_IDLE;
    endcase

    // The next word is requested in the cycle in which it is decided, which
    // saves a cycle per word and pays for the chain's answer time of each record.
    read_now = (state_nxt == WALK_REQ);
    if (read_now && i_req_ready) state_nxt = WALK_WAIT;
  end

  // RESULT
  always_comb begin
    scan_nxt = scan_r;
    if (stop) begin
      scan_nxt.corrupt = fail;
      scan_nxt.partial = fail_partial;
      scan_nxt.partial_commit = fail_partial && partial_commit_nxt;
      scan_nxt.recover_pos = recover_pos_nxt;
      scan_nxt.blank = !fail && (kind_r == POS_TAIL || kind_nxt == POS_TAIL) && (header_r == '0);
      scan_nxt.interrupted = cut_seen_nxt;
      scan_nxt.void_seen = void_seen_nxt;
      scan_nxt.image_end = header_nxt;
      scan_nxt.segments = fail ? '0 : segments_nxt;
      scan_nxt.records = fail ? '0 : records_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= WALK_IDLE;
      kind_r           <= POS_HEADER;
      stage_r          <= 1'b0;
      pos_r            <= '0;
      header_r         <= '0;
      seg_end_r        <= '0;
      crc_pos_r        <= '0;
      len_r            <= '0;
      half_r           <= 1'b0;
      partial_r        <= 1'b0;
      partial_commit_r <= 1'b0;
      recover_pos_r    <= '0;
      crc_r            <= '0;
      inst_r           <= '0;
      word1_r          <= '0;
      word2_r          <= '0;
      any_segment_r    <= 1'b0;
      void_seen_r      <= 1'b0;
      cut_seen_r       <= 1'b0;
      segments_r       <= '0;
      records_r        <= '0;
      any_record_r     <= 1'b0;
      open_r           <= 1'b0;
      finish_r         <= 1'b0;
      scan_r           <= '0;
      done_r           <= 1'b0;
      open_pulse_r     <= 1'b0;
      go_r             <= 1'b0;
      close_r          <= 1'b0;
      target_r         <= '0;
      word_r           <= '0;
    end else begin
      state_r          <= state_nxt;
      kind_r           <= kind_nxt;
      pos_r            <= pos_nxt;
      header_r         <= header_nxt;
      seg_end_r        <= seg_end_nxt;
      crc_pos_r        <= crc_pos_nxt;
      len_r            <= len_nxt;
      half_r           <= half_nxt;
      partial_r        <= partial_nxt;
      partial_commit_r <= partial_commit_nxt;
      recover_pos_r    <= recover_pos_nxt;
      crc_r            <= crc_nxt;
      inst_r           <= inst_nxt;
      word1_r          <= word1_nxt;
      word2_r          <= word2_nxt;
      any_segment_r    <= any_segment_nxt;
      void_seen_r      <= void_seen_nxt;
      cut_seen_r       <= cut_seen_nxt;
      segments_r       <= segments_nxt;
      records_r        <= records_nxt;
      any_record_r     <= any_record_nxt;
      open_r           <= open_nxt;
      finish_r         <= finish_nxt;
      scan_r           <= scan_nxt;
      done_r           <= done;
      open_pulse_r     <= open_set;
      go_r             <= go_set;
      close_r          <= close_set;
      if (go_set) begin
        target_r <= inst_r;
        word_r   <= record;
      end
      if (i_start && state_r == WALK_IDLE) stage_r <= i_stage;
    end
  end

  // OUTPUTS
  assign o_done = done_r;
  assign o_scan = scan_r;
  assign o_req_valid = read_now;
  assign o_req_addr = pos_nxt[FUSE_ADDR_W-1:0];
  assign o_open = open_pulse_r;
  assign o_go = go_r;
  assign o_target = target_r;
  assign o_word = word_r;
  assign o_close = close_r;
  assign o_open_nxt = open_set;
  assign o_go_nxt = go_set;
  assign o_close_nxt = close_set;
  assign o_target_nxt = go_set ? inst_r : target_r;

  logic unused;
  assign unused = ^{i_rd.corrected, i_rd.data[FUSE_DATA_W-1:REPAIR_W-2*FUSE_DATA_W]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == WALK_IDLE);

  a_read_in_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> pos_nxt < FUSE_END);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && state_r != WALK_IDLE |-> state_r == WALK_WAIT);

  a_body_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == WALK_WAIT && kind_r == POS_BODY |-> pos_r > header_r && pos_r <= crc_pos_r);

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

  a_stream_only_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |-> stage_r);

  a_open_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |-> !moving_r && $past(!open_r));

  a_go_in_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go |-> open_r && !moving_r && !o_open);

  a_close_in_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close |-> open_r && !moving_r && !o_open && !o_go);

  a_go_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go |-> 32'(o_target) < NUM_INST);

  a_targets_ascend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go && went_r |-> o_target > last_target_r);

  a_at_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_at |-> state_r == WALK_ROTATE);

  a_closed_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_closed |-> state_r == WALK_CLOSE);

  a_no_read_while_moving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    moving_r && !i_at && !i_closed |-> !o_req_valid);

  a_done_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !open_r);

  a_record_applies_spares :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go |-> (spare_enables(
      o_word
  ) & ~SPARE_ALLOWED[o_target]) == '0);

  a_cut_segment_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == WALK_WAIT && i_rd_valid && kind_r == POS_COMMIT && i_rd.blank
    |-> kind_nxt == POS_HEADER && header_nxt == seg_end_r);

  a_header_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    header_nxt != header_r |-> header_nxt > header_r || state_r == WALK_IDLE);

  // The scan counts never fall until the next attempt, so they stay at all ones
  a_segments_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(state_r == WALK_IDLE && i_start) |=> segments_r >= $past(
      segments_r
  ));

  a_records_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(state_r == WALK_IDLE && i_start) |=> records_r >= $past(
      records_r
  ));
`endif

endmodule
