// Proof wrapper of the fuse load walk: time bound per attempt, reads in order, no failed segment kept.
module cmb_fuse_walk_fv
  import cmb_pkg::*;
  import cmb_fuse_pkg::*;
#(
    parameter int unsigned STIM_W = 64
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       3:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned START_COST = 4;  // cycles of an attempt besides its reads
  localparam int unsigned SLACK_MAX = START_COST + 2 * (2 + 3);  // unused credit of two reads
  localparam int unsigned SLACK_W = $clog2(SLACK_MAX + 6);

  typedef enum logic [1:0] {
    AT_HEADER,
    AT_COMMIT,
    AT_BODY,
    AT_TAIL
  } place_e;

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets, which
  // leave time for whole attempts. The proof reads every fuse word from free
  // bits, which covers every array content because an attempt reads each
  // word at most once. The bench reads the example image of the
  // specification, once or twice, with rare flipped bits instead.
  logic                   rst_n;
  logic                   start_pick;
  logic                   stage_in;
  logic                   sense_in;
  logic                   at_pick;
  logic                   closed_pick;
  logic [FUSE_WORD_W-1:0] rdata;

  assign rst_n       = |{i_stim[21:14], i_stim[7:0]};
  assign start_pick  = i_stim[8];
  assign stage_in    = i_stim[9];
  assign sense_in    = i_stim[10];
  assign at_pick     = i_stim[11];
  assign closed_pick = i_stim[12];

`ifdef FORMAL
  assign rdata = i_stim[STIM_W-1-:FUSE_WORD_W];
`else
  localparam logic [6:0][FUSE_WORD_W-1:0] EXAMPLE = {
    39'h05F3CF3CF3,
    39'h7216A92D02,
    39'h4F00105000,
    39'h0000000000,
    39'h0000000000,
    39'h0C00000003,
    39'h49C5B01507
  };

  logic                   twice_r;
  logic [FUSE_WORD_W-1:0] image_word;
  logic [FUSE_WORD_W-1:0] flips;

  always_ff @(posedge i_clk) begin
    if (start && (walk_state == 3'd0)) twice_r <= i_stim[13];
  end

  always_comb begin
    image_word = '0;
    if (32'(fuse_addr) < 7) image_word = EXAMPLE[fuse_addr];
    else if (twice_r && (32'(fuse_addr) < 14)) image_word = EXAMPLE[32'(fuse_addr)-7];
    flips = '0;
    if (&i_stim[28:22]) flips[32'(i_stim[34:29])%FUSE_WORD_W] = 1'b1;
    if (&i_stim[28:22] && &i_stim[36:35]) flips[32'(i_stim[42:37])%FUSE_WORD_W] = 1'b1;
  end

  assign rdata = image_word ^ flips;
`endif

  // PORT AND WALK
  // The load path of the controller: the walk requests words straight from
  // the macro port. The sense length is 1 or 2 and held during an attempt.
  logic                           start;
  logic                           stage_r;
  logic         [    SENSE_W-1:0] sense_len_r;
  logic                           done;
  fuse_scan_t                     scan;
  logic                           req_valid;
  logic                           req_ready;
  logic         [FUSE_ADDR_W-1:0] req_addr;
  logic                           rd_valid;
  fuse_read_t                     rd;
  logic                           open;
  logic                           go;
  logic         [     INST_W-1:0] target;
  repair_word_t                   word;
  logic                           at;
  logic                           close;
  logic                           closed;
  logic         [FUSE_ADDR_W-1:0] fuse_addr;
  logic                           fuse_sense;
  logic                           live_r;  // attempt running
  logic         [            2:0] walk_state;

  assign walk_state = u_walk.state_r;
  assign start      = start_pick && !live_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stage_r     <= 1'b0;
      sense_len_r <= SENSE_W'(1);
    end else if (start) begin
      stage_r     <= stage_in;
      sense_len_r <= SENSE_W'(sense_in) + SENSE_W'(1);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  cmb_fuse_port u_port (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_sense_len (start ? SENSE_W'(sense_in) + SENSE_W'(1) : sense_len_r),
      .i_pulse_len (PULSE_W'(1)),
      .i_req_valid (req_valid),
      .o_req_ready (req_ready),
      .i_req_pgm   (1'b0),
      .i_req_addr  (req_addr),
      .i_req_bit   ('0),
      .o_rd_valid  (rd_valid),
      .o_rd        (rd),
      .o_pgm_done  (),
      .o_fuse_addr (fuse_addr),
      .o_fuse_sense(fuse_sense),
      .i_fuse_rdata(rdata),
      .o_fuse_pgm  (),
      .o_fuse_bit  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic              open_nxt;
  logic              go_nxt;
  logic              close_nxt;
  logic [INST_W-1:0] target_nxt;

  cmb_fuse_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_stage     (start ? stage_in : stage_r),
      .o_done      (done),
      .o_scan      (scan),
      .o_req_valid (req_valid),
      .i_req_ready (req_ready),
      .o_req_addr  (req_addr),
      .i_rd_valid  (rd_valid),
      .i_rd        (rd),
      .o_open      (open),
      .o_go        (go),
      .o_target    (target),
      .o_word      (word),
      .i_at        (at),
      .o_close     (close),
      .i_closed    (closed),
      .o_open_nxt  (open_nxt),
      .o_go_nxt    (go_nxt),
      .o_close_nxt (close_nxt),
      .o_target_nxt(target_nxt)
  );

  // Next values of the chain requests, one cycle on
  logic              open_next_r;
  logic              go_next_r;
  logic              close_next_r;
  logic [INST_W-1:0] target_next_r;
  logic              next_ok;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_next_r   <= 1'b0;
      go_next_r     <= 1'b0;
      close_next_r  <= 1'b0;
      target_next_r <= '0;
    end else begin
      open_next_r   <= open_nxt;
      go_next_r     <= go_nxt;
      close_next_r  <= close_nxt;
      target_next_r <= target_nxt;
    end
  end

  assign next_ok = (open == open_next_r) && (go == go_next_r) && (close == close_next_r)
                && (target == target_next_r);

  // CHAIN
  // The chain answers an advance or a close after any number of cycles.
  logic moving_r;
  logic closing_r;

  assign at     = moving_r && at_pick;
  assign closed = closing_r && closed_pick;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      live_r    <= 1'b0;
      moving_r  <= 1'b0;
      closing_r <= 1'b0;
    end else begin
      if (start) live_r <= 1'b1;
      else if (done) live_r <= 1'b0;
      if (go) moving_r <= 1'b1;
      else if (at) moving_r <= 1'b0;
      if (close) closing_r <= 1'b1;
      else if (closed) closing_r <= 1'b0;
    end
  end

  // GHOST PARSER
  // The image as the specification's load walks it: the place of the next
  // word, the segment and its records, and whether a check has failed. The
  // word code and the CRC step are the package's, whose results the image
  // tests check against an independent codec.
  localparam logic [FUSE_POS_W-1:0] LAST = FUSE_POS_W'(FUSE_WORDS - 1);

  // Length check as the remainder of length x 2^8 divided by x^8 + x^2 + x + 1
  function automatic logic [7:0] length_check_of(input logic [7:0] length);
    logic [15:0] remainder;
    remainder = {length, 8'h00};
    for (int bit_index = 15; bit_index >= 8; bit_index--) begin
      if (remainder[bit_index]) remainder = remainder ^ (16'h0107 << (bit_index - 8));
    end
    return remainder[7:0];
  endfunction

  function automatic logic [SPARE_W-1:0] allowed_spares(input logic [INST_W-1:0] inst);
    logic [SPARE_W-1:0] allowed;
    allowed = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      if (inst == INST_W'(i)) begin
        for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) begin
          allowed[k] = k < int'(cmb_cfg_pkg::INST[i].spare_rows);
        end
        for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) begin
          allowed[MAX_SPARE_ROWS+k] = k < int'(cmb_cfg_pkg::INST[i].spare_cols);
        end
      end
    end
    return allowed;
  endfunction

  place_e                         place_r;
  place_e                         place_nxt;
  logic         [ FUSE_POS_W-1:0] pos_r;  // next word to read
  logic         [ FUSE_POS_W-1:0] pos_nxt;
  logic         [ FUSE_POS_W-1:0] header_r;
  logic         [ FUSE_POS_W-1:0] header_nxt;
  logic         [ FUSE_LEN_W-1:0] len_r;
  logic         [ FUSE_LEN_W-1:0] len_nxt;
  logic                           cut_seen_r;  // a segment was skipped as interrupted
  logic                           cut_seen_nxt;
  logic                           committed_r;  // commit word good
  logic                           committed_nxt;
  logic                           failed_r;
  logic                           failed_nxt;
  logic                           any_segment_r;
  logic                           any_segment_nxt;
  logic         [FUSE_DATA_W-1:0] crc_r;
  logic         [FUSE_DATA_W-1:0] crc_nxt;
  logic                           any_record_r;
  logic                           any_record_nxt;
  logic         [FUSE_DATA_W-1:0] inst_r;
  logic         [FUSE_DATA_W-1:0] inst_nxt;
  logic         [FUSE_DATA_W-1:0] word1_r;
  logic         [FUSE_DATA_W-1:0] word1_nxt;
  logic         [FUSE_DATA_W-1:0] word2_r;
  logic         [FUSE_DATA_W-1:0] word2_nxt;
  logic         [     INST_W-1:0] record_inst_r;
  logic         [     INST_W-1:0] record_inst_nxt;
  repair_word_t                   record_r;
  repair_word_t                   record_nxt;

  logic                           length_ok;
  logic                           header_ok;
  logic         [   FUSE_POS_W:0] header_end;
  logic         [ FUSE_POS_W-1:0] crc_pos;
  logic         [            1:0] part;
  repair_word_t                   record;
  logic         [    SPARE_W-1:0] enables;

  assign header_end = (FUSE_POS_W + 1)'(pos_r) + (FUSE_POS_W + 1)'(rd.data[7:0]);
  assign length_ok = (rd.data[15:8] == length_check_of(rd.data[7:0]));
  assign header_ok  = !rd.uncorrectable && (rd.data[31:16] == 16'hC5B0) && length_ok
                   && (rd.data[7:0] >= 8'd7) && (rd.data[1:0] == 2'b11)
                   && (header_end <= (FUSE_POS_W + 1)'(FUSE_WORDS));
  assign crc_pos = header_r + FUSE_POS_W'(len_r) - FUSE_POS_W'(2);
  assign part = 2'(pos_r - header_r - FUSE_POS_W'(1));
  assign record = repair_word_t'({rd.data[REPAIR_W-2*FUSE_DATA_W-1:0], word2_r, word1_r});

  always_comb begin
    for (int unsigned k = 0; k < MAX_SPARE_ROWS; k++) enables[k] = record.rows[k].en;
    for (int unsigned k = 0; k < MAX_SPARE_COLS; k++) enables[MAX_SPARE_ROWS+k] = record.cols[k].en;
  end

  always_comb begin
    place_nxt       = place_r;
    pos_nxt         = pos_r;
    header_nxt      = header_r;
    len_nxt         = len_r;
    cut_seen_nxt    = cut_seen_r;
    committed_nxt   = committed_r;
    failed_nxt      = failed_r;
    any_segment_nxt = any_segment_r;
    crc_nxt         = crc_r;
    any_record_nxt  = any_record_r;
    inst_nxt        = inst_r;
    word1_nxt       = word1_r;
    word2_nxt       = word2_r;
    record_inst_nxt = record_inst_r;
    record_nxt      = record_r;

    if (rd_valid && live_r) begin
      unique case (place_r)
        AT_HEADER: begin
          if (rd.blank) begin
            place_nxt = AT_TAIL;
            pos_nxt   = pos_r + 1'b1;
          end else if (rd.void_word) begin
            if ((pos_r == LAST) && !any_segment_r) failed_nxt = 1'b1;
            header_nxt = pos_r + 1'b1;
            pos_nxt    = pos_r + 1'b1;
          end else if (header_ok) begin
            any_segment_nxt = 1'b1;
            any_record_nxt  = 1'b0;
            len_nxt         = rd.data[7:0];
            place_nxt       = AT_COMMIT;
            pos_nxt         = header_end[FUSE_POS_W-1:0] - 1'b1;
            crc_nxt         = crc32c_step(CRC_INIT, rd.data);
          end else begin
            failed_nxt = 1'b1;
            place_nxt  = AT_TAIL;
            pos_nxt    = pos_r + 1'b1;
          end
        end

        // A blank commit position skips the segment, whatever its body holds.
        AT_COMMIT: begin
          committed_nxt = !rd.uncorrectable && (rd.data == FUSE_COMMIT);
          if (rd.blank) begin
            cut_seen_nxt = 1'b1;
            place_nxt    = AT_HEADER;
            header_nxt   = header_r + FUSE_POS_W'(len_r);
            pos_nxt      = header_r + FUSE_POS_W'(len_r);
          end else begin
            if (rd.uncorrectable || (rd.data != FUSE_COMMIT)) failed_nxt = 1'b1;
            place_nxt = AT_BODY;
            pos_nxt   = header_r + 1'b1;
          end
        end

        AT_BODY: begin
          if (rd.uncorrectable) begin
            failed_nxt = 1'b1;
          end else if (pos_r == crc_pos) begin
            if (rd.data != ~crc_r) failed_nxt = 1'b1;
          end else begin
            crc_nxt = crc32c_step(crc_r, rd.data);
            unique case (part)
              2'd0: begin
                if ((rd.data >= FUSE_DATA_W'(NUM_INST)) || (any_record_r && (rd.data <= inst_r))) begin
                  failed_nxt = 1'b1;
                end
                inst_nxt       = rd.data;
                any_record_nxt = 1'b1;
              end
              2'd1: word1_nxt = rd.data;
              2'd2: word2_nxt = rd.data;
              default: begin
                if ((enables & ~allowed_spares(INST_W'(inst_r))) != '0) failed_nxt = 1'b1;
                record_inst_nxt = INST_W'(inst_r);
                record_nxt      = record;
              end
            endcase
          end
          if ((pos_r == crc_pos) && committed_r) begin
            place_nxt  = AT_HEADER;
            header_nxt = crc_pos + FUSE_POS_W'(2);
            pos_nxt    = crc_pos + FUSE_POS_W'(2);
          end else if (pos_r == crc_pos) begin
            place_nxt = AT_TAIL;
            pos_nxt   = crc_pos + FUSE_POS_W'(2);
          end else begin
            pos_nxt = pos_r + 1'b1;
          end
        end

        default: begin
          if (!rd.blank) failed_nxt = 1'b1;
          pos_nxt = pos_r + 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || start) begin
      place_r       <= AT_HEADER;
      pos_r         <= '0;
      header_r      <= '0;
      len_r         <= '0;
      cut_seen_r    <= 1'b0;
      committed_r   <= 1'b0;
      failed_r      <= 1'b0;
      any_segment_r <= 1'b0;
      crc_r         <= '0;
      any_record_r  <= 1'b0;
      inst_r        <= '0;
      word1_r       <= '0;
      word2_r       <= '0;
      record_inst_r <= '0;
      record_r      <= '0;
    end else begin
      place_r       <= place_nxt;
      pos_r         <= pos_nxt;
      header_r      <= header_nxt;
      len_r         <= len_nxt;
      cut_seen_r    <= cut_seen_nxt;
      committed_r   <= committed_nxt;
      failed_r      <= failed_nxt;
      any_segment_r <= any_segment_nxt;
      crc_r         <= crc_nxt;
      any_record_r  <= any_record_nxt;
      inst_r        <= inst_nxt;
      word1_r       <= word1_nxt;
      word2_r       <= word2_nxt;
      record_inst_r <= record_inst_nxt;
      record_r      <= record_nxt;
    end
  end

  // TIME
  // Each word read is paid S + 3 cycles when it is requested, and an attempt
  // START_COST more. Cycles in which the walk waits for the chain are the
  // chain's, so they are not charged here. Credit saturates at SLACK_MAX, so
  // no stretch of an attempt can live on more than that much earlier credit.
  logic               charged;
  logic               credited;
  logic               chain_wait;
  logic [SLACK_W-1:0] slack_r;
  logic [SLACK_W-1:0] slack_sum;
  logic               overdrawn_r;

  assign chain_wait = (walk_state == 3'd3) || (walk_state == 3'd4);
  assign charged = live_r && !chain_wait;
  assign credited = req_valid && req_ready;
  assign slack_sum  = slack_r - SLACK_W'(charged) + (credited ? SLACK_W'(sense_len_r) + SLACK_W'(3) : '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slack_r     <= '0;
      overdrawn_r <= 1'b0;
    end else if (start) begin
      slack_r     <= SLACK_W'(START_COST - 1) + (credited ? SLACK_W'(sense_in) + SLACK_W'(4) : '0);
      overdrawn_r <= 1'b0;
    end else if (live_r) begin
      if ((slack_r == '0) && charged && !credited) overdrawn_r <= 1'b1;
      slack_r <= (32'(slack_sum) > SLACK_MAX) ? SLACK_W'(SLACK_MAX) : slack_sum;
    end
  end

  // DESIGN STATE
  // The proof is by induction, which needs the invariants below on the walk
  // and the port. A read is in flight exactly while the walk waits for it,
  // and the slack covers the cycles it still takes. The walk's position,
  // segment and check state equal the parser's, and a failure that has not
  // stopped the walk yet is one that ends in a corrupt result: a bad header
  // or commit word leaves the rest of the array to be checked for RECOVER.
  localparam logic [2:0] WALK_IDLE = 3'd0;
  localparam logic [2:0] WALK_REQ = 3'd1;
  localparam logic [2:0] WALK_WAIT = 3'd2;
  localparam logic [2:0] WALK_ROTATE = 3'd3;
  localparam logic [2:0] WALK_CLOSE = 3'd4;

  logic               reading;
  logic [SLACK_W-1:0] read_left;  // charged cycles before the answer
  logic               walking;
  logic               port_ok;
  logic               parse_ok;
  logic               body;
  logic [        1:0] body_part;

  assign reading = u_port.active_r || u_port.capture_r || u_port.rd_valid_r;
  assign read_left = u_port.active_r ? SLACK_W'(u_port.count_r) + SLACK_W'(2)
                   : SLACK_W'(u_port.capture_r);
  assign walking = live_r && !done;
  assign body = (place_r == AT_BODY);
  assign body_part = 2'(pos_r - header_r - FUSE_POS_W'(1));

  always_comb begin
    port_ok = !u_port.pgm_r && (sense_len_r != '0) && (sense_len_r <= SENSE_W'(2))
           && (u_port.count_r < PULSE_W'(sense_len_r)) && (32'(slack_r) <= SLACK_MAX)
           && (!u_port.rd_valid_r || (u_port.rd_r == fuse_decode(u_port.raw_r))) &&
        (walk_state <= WALK_CLOSE) && ((walk_state == WALK_ROTATE) == (go || moving_r)) &&
        !(go && moving_r) && ((walk_state == WALK_CLOSE) == (close || closing_r)) &&
        !(close && closing_r) &&
        (32'(u_port.active_r) + 32'(u_port.capture_r) + 32'(u_port.rd_valid_r) <= 1);
    if (!walking) begin
      port_ok = port_ok && (walk_state == WALK_IDLE) && !reading && !u_walk.open_r
             && (!live_r || (slack_r != '0));
    end else if (walk_state == WALK_WAIT) begin
      port_ok = port_ok && reading && (32'(slack_r) >= 32'(read_left) + 2);
    end else begin
      port_ok = port_ok && (walk_state != WALK_IDLE) && (walk_state != WALK_REQ) && !reading
             && (slack_r != '0);
    end
  end

  always_comb begin
    parse_ok = (u_walk.stage_r == stage_r) && (u_walk.cut_seen_r == cut_seen_r);
    if (walking && (walk_state != WALK_CLOSE)) begin
      parse_ok = parse_ok && (u_walk.kind_r == place_r) && (u_walk.pos_r == pos_r)
              && (u_walk.header_r == header_r) && (u_walk.any_segment_r == any_segment_r)
              && (32'(pos_r) < FUSE_WORDS) && (header_r <= pos_r)
              && ((place_r == AT_TAIL) || !u_walk.partial_r);
      unique case (place_r)
        AT_HEADER: parse_ok = parse_ok && (pos_r == header_r) && !failed_r && !u_walk.open_r;
        AT_COMMIT: begin
          parse_ok = parse_ok && !failed_r && !u_walk.open_r && (u_walk.len_r == len_r)
                  && !any_record_r && !u_walk.any_record_r
                  && (32'(header_r) + 32'(len_r) <= FUSE_WORDS) && (len_r >= 8'd7) && (len_r[1:0] == 2'b11) && (u_walk.crc_r == crc_r)
                  && (32'(pos_r) == 32'(header_r) + 32'(len_r) - 1)
                  && (u_walk.seg_end_r == header_r + FUSE_POS_W'(len_r))
                  && (u_walk.crc_pos_r == crc_pos);
        end
        AT_BODY: begin
          parse_ok = parse_ok && (u_walk.len_r == len_r) && (len_r >= 8'd7)
                  && (32'(header_r) + 32'(len_r) <= FUSE_WORDS)
                  && (len_r[1:0] == 2'b11) && (pos_r > header_r) && (pos_r <= crc_pos)
                  && (u_walk.seg_end_r == header_r + FUSE_POS_W'(len_r))
                  && (u_walk.crc_pos_r == crc_pos) && (u_walk.half_r == !committed_r)
                  && (failed_r == u_walk.half_r)
                  && (u_walk.open_r == (stage_r && committed_r))
                  && (u_walk.any_record_r == any_record_r)
                  && (u_walk.crc_r == crc_r)
                  && (!any_record_r || failed_r || ((inst_r < FUSE_DATA_W'(NUM_INST))
                      && (u_walk.inst_r == INST_W'(inst_r))))
                  && ((body_part < 2'd2) || (u_walk.word1_r == word1_r))
                  && ((body_part < 2'd3) || (u_walk.word2_r == word2_r))
                  && (any_record_r == (pos_r > header_r + FUSE_POS_W'(1)));
        end
        default:   parse_ok = parse_ok && !u_walk.open_r && (u_walk.partial_r == failed_r);
      endcase
    end else if (walking) begin
      parse_ok = parse_ok && u_walk.open_r && (!failed_r || u_walk.scan_r.corrupt || !u_walk.finish_r)
              && (!u_walk.finish_r || !failed_r || u_walk.scan_r.corrupt)
              && (u_walk.finish_r || (!failed_r && !u_walk.partial_r && (place_r == AT_HEADER)
                  && (u_walk.kind_r == place_r) && (u_walk.pos_r == pos_r)
                  && (u_walk.header_r == header_r) && (pos_r == header_r)
                  && (32'(pos_r) < FUSE_WORDS) && (u_walk.any_segment_r == any_segment_r)))
              && (!u_walk.finish_r || (u_walk.scan_r.interrupted == cut_seen_r));
    end else begin
      parse_ok = parse_ok && (u_walk.scan_r.interrupted == cut_seen_r);
    end
  end

  // SCAN COUNTS
  // Both counts of the cycle before, kept until the next attempt
  logic [FUSE_COUNT_W-1:0] segments_past_r;
  logic [FUSE_COUNT_W-1:0] records_past_r;
  logic                    counts_kept_r;  // no reset or start in the last cycle

  always_ff @(posedge i_clk) begin
    segments_past_r <= u_walk.segments_r;
    records_past_r  <= u_walk.records_r;
    counts_kept_r   <= rst_n && !start;
  end

  // Activity seen by the bench
  assign o_events = {
    done && !scan.corrupt && (scan.segments != '0), done && scan.corrupt, go, open
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_within_time_f :
  assert property (@(posedge i_clk) !rst_n || !overdrawn_r);

  a_read_order_f :
  assert property (@(posedge i_clk) !rst_n || !req_valid
    || (live_r ? ({1'b0, req_addr} == pos_nxt) : (!start || (req_addr == '0))));

  a_failed_corrupt_f :
  assert property (@(posedge i_clk) !rst_n || !done || !failed_r || scan.corrupt);

  a_interrupted_f :
  assert property (@(posedge i_clk) !rst_n || !done || (scan.interrupted == cut_seen_r));

  a_stream_committed_f :
  assert property (@(posedge i_clk) !rst_n || !open || (stage_r && committed_r && !failed_r));

  a_stream_checked_f :
  assert property (@(posedge i_clk) !rst_n || !go
    || (committed_r && !failed_r && (target == record_inst_r) && (word == record_r)));

  a_walk_port_f :
  assert property (@(posedge i_clk) !rst_n || port_ok);

  a_next_requests_f :
  assert property (@(posedge i_clk) !rst_n || next_ok);

  a_walk_parse_f :
  assert property (@(posedge i_clk) !rst_n || parse_ok);

  a_segments_saturates_f :
  assert property (@(posedge i_clk)
    !rst_n || !counts_kept_r || (u_walk.segments_r >= segments_past_r));

  a_records_saturates_f :
  assert property (@(posedge i_clk)
    !rst_n || !counts_kept_r || (u_walk.records_r >= records_past_r));

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  a_within_time :
  assert property (@(posedge i_clk) disable iff (!rst_n) !overdrawn_r);

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    req_valid |-> (live_r ? {1'b0, req_addr} == pos_nxt : !start || req_addr == '0));

  a_failed_corrupt :
  assert property (@(posedge i_clk) disable iff (!rst_n) done && failed_r |-> scan.corrupt);

  a_interrupted :
  assert property (@(posedge i_clk) disable iff (!rst_n) done |-> scan.interrupted == cut_seen_r);

  a_stream_committed :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    open |-> stage_r && committed_r && !failed_r);

  a_stream_checked :
  assert property (@(posedge i_clk) disable iff (!rst_n) go |->
    committed_r && !failed_r && target == record_inst_r && word == record_r);

  a_walk_port :
  assert property (@(posedge i_clk) disable iff (!rst_n) port_ok);

  a_walk_parse :
  assert property (@(posedge i_clk) disable iff (!rst_n) parse_ok);

  a_segments_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n) !start |=> u_walk.segments_r >= $past(
      u_walk.segments_r
  ));

  a_records_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n) !start |=> u_walk.records_r >= $past(
      u_walk.records_r
  ));

  a_next_requests :
  assert property (@(posedge i_clk) disable iff (!rst_n) next_ok);
`endif

endmodule
