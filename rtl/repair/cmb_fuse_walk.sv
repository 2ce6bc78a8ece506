// Fuse image walk, one attempt, with record staging.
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
    input  logic       i_stage,  // write the records of checked segments to the repair segments
    output logic       o_done,   // one cycle, o_scan holds until the next start
    output fuse_scan_t o_scan,

    // word reads
    output logic                         o_req_valid,
    input  logic                         i_req_ready,
    output logic       [FUSE_ADDR_W-1:0] o_req_addr,
    input  logic                         i_rd_valid,
    input  fuse_read_t                   i_rd,

    // repair segments
    output logic                      o_seg_write,
    output logic         [INST_W-1:0] o_seg_inst,
    output repair_word_t              o_seg_word
);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_REQ,
    WALK_WAIT
  } walk_state_e;

  // Kind of the word being read. The commit word of a segment is read right
  // after its header, so the body is walked knowing whether it was committed.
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
  logic                            cut_r;  // commit position blank, segment skipped
  logic                            cut_nxt;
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
  fuse_scan_t                      scan_r;
  fuse_scan_t                      scan_nxt;
  logic                            done_r;
  logic                            stop;
  logic                            fail;
  logic                            fail_partial;
  logic                            seg_write;

  // WORD CHECKS
  logic         [    FUSE_POS_W:0] header_sum;
  logic         [  FUSE_LEN_W-1:0] header_len;
  logic                            header_ok;
  logic                            commit_ok;
  logic         [             1:0] part;
  repair_word_t                    record;
  logic         [     SPARE_W-1:0] spare_en;
  logic                            spare_bad;
  logic                            inst_bad;
  logic                            crc_bad;

  assign header_len = i_rd.data[FUSE_LEN_W-1:0];
  assign header_sum = (FUSE_POS_W + 1)'(header_r) + (FUSE_POS_W + 1)'(header_len);
  assign header_ok = !i_rd.uncorrectable
                  && (i_rd.data[31:16] == FUSE_HEADER_TAG)
                  && (i_rd.data[15:8] == '0)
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
  always_comb begin
    for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) begin
      spare_en[k] = record.rows[k].en;
    end
    for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) begin
      spare_en[MAX_SPARE_ROWS+k] = record.cols[k].en;
    end
  end
  assign spare_bad = |(spare_en & ~SPARE_ALLOWED[inst_r]);
  assign inst_bad  = i_rd.data >= FUSE_DATA_W'(NUM_INST);
  assign crc_bad   = i_rd.data != ~crc_r;

  // WALK
  always_comb begin
    state_nxt          = state_r;
    kind_nxt           = kind_r;
    pos_nxt            = pos_r;
    header_nxt         = header_r;
    seg_end_nxt        = seg_end_r;
    crc_pos_nxt        = crc_pos_r;
    len_nxt            = len_r;
    cut_nxt            = cut_r;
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
    stop               = 1'b0;
    fail               = 1'b0;
    fail_partial       = 1'b0;
    seg_write          = 1'b0;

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

      WALK_REQ: begin
        if (i_req_ready) state_nxt = WALK_WAIT;
      end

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

            // A partial commit word is walked like a good one, so that RECOVER
            // knows whether the rest of the segment checks out.
            POS_COMMIT: begin
              kind_nxt = POS_BODY;
              pos_nxt  = header_r + 1'b1;
              cut_nxt  = i_rd.blank;
              half_nxt = !i_rd.blank && !commit_ok;
              if (!i_rd.blank && !commit_ok && !commit_partial) begin
                stop = 1'b1;
                fail = 1'b1;
              end
            end

            // Skipped segments are only searched for the commit constant.
            POS_BODY: begin
              if (cut_r) begin
                fail = commit_ok;
              end else if (i_rd.uncorrectable) begin
                fail = 1'b1;
              end else if (pos_r == crc_pos_r) begin
                fail = crc_bad;
              end else begin
                crc_nxt = crc32c_step(crc_r, i_rd.data);
                unique case (part)
                  2'd0: begin
                    fail     = inst_bad;
                    inst_nxt = i_rd.data[INST_W-1:0];
                  end
                  2'd1: word1_nxt = i_rd.data;
                  2'd2: word2_nxt = i_rd.data;
                  default: begin
                    fail      = spare_bad;
                    seg_write = stage_r && !spare_bad;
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
                header_nxt = seg_end_r;
                kind_nxt   = POS_HEADER;
                pos_nxt    = seg_end_r;
                stop       = (seg_end_r == FUSE_END);
                if (cut_r) begin
                  cut_seen_nxt = 1'b1;
                end else begin
                  segments_nxt = segments_r + 1'b1;
                  records_nxt  = records_r + FUSE_COUNT_W'(len_r[FUSE_LEN_W-1:2]);
                end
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
          if (stop) state_nxt = WALK_IDLE;
        end
      end

      default: state_nxt = WALK_IDLE;
    endcase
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
      cut_r            <= 1'b0;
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
      scan_r           <= '0;
      done_r           <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      kind_r           <= kind_nxt;
      pos_r            <= pos_nxt;
      header_r         <= header_nxt;
      seg_end_r        <= seg_end_nxt;
      crc_pos_r        <= crc_pos_nxt;
      len_r            <= len_nxt;
      cut_r            <= cut_nxt;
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
      scan_r           <= scan_nxt;
      done_r           <= stop;
      if (i_start && state_r == WALK_IDLE) stage_r <= i_stage;
    end
  end

  // OUTPUTS
  assign o_done      = done_r;
  assign o_scan      = scan_r;
  assign o_req_valid = (state_r == WALK_REQ);
  assign o_req_addr  = pos_r[FUSE_ADDR_W-1:0];
  assign o_seg_write = seg_write;
  assign o_seg_inst  = inst_r;
  assign o_seg_word  = record;

  logic unused;
  assign unused = ^{i_rd.corrected, i_rd.data[FUSE_DATA_W-1:REPAIR_W-2*FUSE_DATA_W]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == WALK_IDLE);

  a_read_in_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> pos_r < FUSE_END);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && state_r != WALK_IDLE |-> state_r == WALK_WAIT);

  a_body_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == WALK_WAIT && kind_r == POS_BODY |-> pos_r > header_r && pos_r <= crc_pos_r);

  a_stage_only_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seg_write |-> stage_r && kind_r == POS_BODY && !cut_r && 32'(inst_r) < NUM_INST);

  a_header_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    header_nxt != header_r |-> header_nxt > header_r || state_r == WALK_IDLE);
`endif

endmodule
