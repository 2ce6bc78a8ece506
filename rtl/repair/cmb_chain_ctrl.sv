// Repair chain controller: commands, rotations, the window and the fuse controller's access.
module cmb_chain_ctrl
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    // commands accepted by the register block or the retest hand-over
    input  logic                           i_capture,
    input  logic                           i_use_analysis,  // with i_capture
    input  logic                           i_shift,
    input  logic                           i_replace,
    input  logic                           i_update,
    input  logic                           i_inst_write,
    input  logic         [CHAIN_WORDS-1:0] i_window_write,
    input  logic         [ REG_DATA_W-1:0] i_wdata,
    output logic         [     INST_W-1:0] o_chain_inst,
    output repair_word_t                   o_window,
    output logic                           o_window_valid,
    output logic                           o_captured,
    output logic                           o_valid,
    output logic                           o_rotating,      // a SHIFT or REPLACE rotation runs
    output logic                           o_busy,          // rotation or commands in the tree
    output logic                           o_applied,       // the wrappers take the segments

    // fuse controller
    input  logic                      i_fuse_clear,
    input  logic                      i_fuse_capture,
    input  logic                      i_fuse_update,
    input  logic                      i_fuse_open,
    input  logic                      i_fuse_go,
    input  logic         [INST_W-1:0] i_fuse_target,
    input  repair_word_t              i_fuse_word,
    input  logic                      i_fuse_subst,    // with i_fuse_go, 0 collects the target
    input  logic                      i_fuse_close,
    output logic                      o_fuse_at,
    output repair_word_t              o_fuse_word,     // valid with o_fuse_at
    output logic                      o_fuse_closed,

    // segments
    output chain_cmd_t o_cmd,     // root of the fan-out tree
    output logic       o_serial,  // to the segment of the last instance
    input  logic       i_serial   // from the segment of instance 0
);

  // CHAIN LAYOUT
  function automatic int unsigned seg_len(input int unsigned inst);
    if (inst >= NUM_INST) return 0;
    return repair_seg_len(
        int'(cmb_cfg_pkg::INST[inst].spare_rows), int'(cmb_cfg_pkg::INST[inst].spare_cols)
    );
  endfunction

  // Segments pass the controller from instance 0 up, so instance i starts
  // after the segments of the instances below it.
  function automatic int unsigned seg_start(input int unsigned inst);
    int unsigned start = 0;
    for (int unsigned j = 0; j < NUM_INST; j++) begin
      if (j < inst) start += seg_len(j);
    end
    return start;
  endfunction

  localparam int unsigned CHAIN_LEN = seg_start(NUM_INST);
  localparam int unsigned ROTATION = CHAIN_LEN + 1;  // the loop register adds one shift
  localparam int unsigned POS_W = $clog2(ROTATION + 1);
  localparam int unsigned WORD_LAST_W = REPAIR_W - (CHAIN_WORDS - 1) * REG_DATA_W;
  localparam logic [POS_W-1:0] ROTATION_POS = POS_W'(ROTATION);

  typedef struct packed {
    logic             valid;  // an instance of the build
    logic [POS_W-1:0] start;  // shifts before its first bit reaches the loop register
    logic [POS_W-1:0] stop;   // shifts after its last bit has
    logic [POS_W-1:0] reach;  // stop plus CHAIN_LAT, within the rotation
    logic [2:0]       rows;
    logic [1:0]       cols;
  } place_t;

  typedef place_t [MAX_INST-1:0] place_table_t;

  // Numbers past the instances point behind the last segment.
  function automatic place_table_t place_table();
    place_table_t table_value;
    for (int unsigned i = 0; i < MAX_INST; i++) begin
      table_value[i].valid = (i < NUM_INST);
      table_value[i].start = POS_W'((i < NUM_INST) ? seg_start(i) : CHAIN_LEN);
      table_value[i].stop = POS_W'((i < NUM_INST) ? seg_start(i) + seg_len(i) : CHAIN_LEN);
      table_value[i].reach = (32'(table_value[i].stop) + CHAIN_LAT < ROTATION) ?
          POS_W'(32'(table_value[i].stop) + CHAIN_LAT) : POS_W'(ROTATION);
      table_value[i].rows = (i < NUM_INST) ? cmb_cfg_pkg::INST[i].spare_rows : '0;
      table_value[i].cols = (i < NUM_INST) ? cmb_cfg_pkg::INST[i].spare_cols : '0;
    end
    return table_value;
  endfunction

  localparam place_table_t PLACE = place_table();

  // Segment bits of a word for a given spare count
  function automatic logic [REPAIR_W-1:0] compress(input repair_word_t word, input logic [2:0] rows,
                                                   input logic [1:0] cols);
    logic [REPAIR_W-1:0] bits = '0;
    for (int unsigned r = 0; r <= MAX_SPARE_ROWS; r++) begin
      for (int unsigned c = 0; c <= MAX_SPARE_COLS; c++) begin
        if ((32'(rows) == r) && (32'(cols) == c)) bits = repair_compress(word, r, c);
      end
    end
    return bits;
  endfunction

  // Collected bits enter at the top, so a segment of L bits sits in the top L.
  function automatic repair_word_t expand(input logic [REPAIR_W-1:0] collected,
                                          input logic [2:0] rows, input logic [1:0] cols);
    repair_word_t word = '0;
    for (int unsigned r = 0; r <= MAX_SPARE_ROWS; r++) begin
      for (int unsigned c = 0; c <= MAX_SPARE_COLS; c++) begin
        if ((32'(rows) == r) && (32'(cols) == c)) begin
          word = repair_expand(collected >> (REPAIR_W - repair_seg_len(r, c)), r, c);
        end
      end
    end
    return word;
  endfunction

  // COMMANDS
  // Host and hand-over commands arrive from the repair controller's command
  // register, which keeps the register decode out of the target lookup. The
  // fuse controller's come straight in, so a record costs no cycle.
  logic host_rotate;
  logic capture;
  logic update;
  logic begin_rotation;
  logic begin_target;

  assign host_rotate    = i_shift | i_replace;
  assign capture        = i_capture | i_fuse_capture;
  assign update         = i_update | i_fuse_update;
  assign begin_rotation = host_rotate | i_fuse_open;
  assign begin_target   = host_rotate | i_fuse_go;

  // TARGET
  // A new target takes effect in the cycle of its command, so a go can issue
  // its first shift at once. Fuse records then cost no cycle of their own.
  logic         [  INST_W-1:0] chain_inst_r;
  repair_word_t                window_r;
  place_t                      place;
  logic                        pending_r;
  logic                        subst_r;
  logic                        target_valid_r;
  logic         [   POS_W-1:0] start_r;
  logic         [   POS_W-1:0] stop_r;
  logic         [         2:0] rows_r;
  logic         [         1:0] cols_r;
  logic         [REPAIR_W-1:0] subst_bits_r;
  logic                        pending;
  logic                        subst;
  logic         [   POS_W-1:0] start;
  logic         [   POS_W-1:0] stop;
  logic         [REPAIR_W-1:0] subst_bits;
  logic         [  INST_W-1:0] target;
  repair_word_t                target_word;

  assign target      = host_rotate ? chain_inst_r : i_fuse_target;
  assign target_word = host_rotate ? window_r : i_fuse_word;
  assign place       = PLACE[target];

  // A fuse rotation opens with an empty target, so the last target of the
  // previous rotation takes no bits of this one.
  always_comb begin
    pending    = pending_r;
    subst      = subst_r;
    start      = start_r;
    stop       = stop_r;
    subst_bits = subst_bits_r;
    if (begin_target) begin
      pending    = 1'b1;
      subst      = host_rotate ? i_replace : i_fuse_subst;
      start      = place.start;
      stop       = place.stop;
      subst_bits = compress(target_word, place.rows, place.cols);
    end else if (i_fuse_open) begin
      subst = 1'b0;
      start = '0;
      stop  = '0;
    end
  end

  // SHIFT ISSUE
  // A rotation issues one shift per cycle up to its limit. A fuse rotation
  // opens with a limit of 0, each go raises it to the end of the target's
  // segment and the close to the full rotation. The bit that a shift brings
  // into the loop register is known at issue, so substitution is decided here.
  // A collecting go runs CHAIN_LAT shifts past its target, which hides the
  // tree latency behind the next record, since the next target lies higher.
  // The shift counts return to 0 when a rotation ends, which keeps the
  // command decode out of their adders.
  logic             rotating_r;
  logic             host_r;
  logic             closing_r;
  logic [POS_W-1:0] issued_r;
  logic [POS_W-1:0] limit_r;
  logic [POS_W-1:0] limit;
  logic [POS_W-1:0] issued_next;
  logic             issue_last;
  logic             shift_issue;
  logic             take;
  logic             rotation_done;

  always_comb begin
    limit = limit_r;
    if (host_rotate || i_fuse_close) begin
      limit = ROTATION_POS;
    end else if (i_fuse_open) begin
      limit = '0;
    end else if (i_fuse_go) begin
      limit = i_fuse_subst ? place.stop : place.reach;
    end
  end

  logic rotating_nxt;
  logic host_nxt;
  logic closing_nxt;

  always_comb begin
    rotating_nxt = rotating_r;
    host_nxt     = host_r;
    closing_nxt  = closing_r;
    if (begin_rotation) begin
      rotating_nxt = 1'b1;
      host_nxt     = host_rotate;
      closing_nxt  = host_rotate;
    end else if (rotation_done) begin
      rotating_nxt = 1'b0;
      host_nxt     = 1'b0;
      closing_nxt  = 1'b0;
    end else if (i_fuse_close) begin
      closing_nxt = 1'b1;
    end
  end

  assign shift_issue = (rotating_r || begin_rotation) && (issued_r < limit);
  assign take        = shift_issue && (issued_r >= start) && (issued_r < stop);
  assign issued_next = issued_r + POS_W'(shift_issue);
  assign issue_last  = ((POS_W + 1)'(issued_r) + 1'b1) >= (POS_W + 1)'(limit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotating_r <= 1'b0;
      host_r     <= 1'b0;
      closing_r  <= 1'b0;
      issued_r   <= '0;
      limit_r    <= '0;
    end else begin
      issued_r   <= rotation_done ? '0 : issued_next;
      limit_r    <= limit;
      rotating_r <= rotating_nxt;
      host_r     <= host_nxt;
      closing_r  <= closing_nxt;
    end
  end

  // SEGMENT TIMING
  // The controller's copies of the commands run CHAIN_LAT cycles behind, so
  // the loop register shifts in the same cycle as the segments.
  logic       [CHAIN_LAT-1:0] shift_pipe_r;
  logic       [CHAIN_LAT-1:0] replace_pipe_r;
  logic       [CHAIN_LAT-1:0] bit_pipe_r;
  logic       [CHAIN_LAT-1:0] update_pipe_r;
  logic       [CHAIN_LAT-1:0] busy_pipe_r;  // host and hand-over commands on their way
  logic       [CHAIN_LAT-1:0] busy_pipe_nxt;
  logic                       shift_now;
  logic                       replace_now;
  chain_cmd_t                 cmd;

  assign cmd = '{
          shift: shift_issue,
          capture: capture,
          use_analysis: i_fuse_capture || (i_capture && i_use_analysis),
          update: update,
          clear: i_fuse_clear
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_pipe_r   <= '0;
      replace_pipe_r <= '0;
      bit_pipe_r     <= '0;
      update_pipe_r  <= '0;
      busy_pipe_r    <= '0;
    end else begin
      shift_pipe_r   <= {shift_pipe_r[CHAIN_LAT-2:0], shift_issue};
      replace_pipe_r <= {replace_pipe_r[CHAIN_LAT-2:0], take && subst};
      bit_pipe_r     <= {bit_pipe_r[CHAIN_LAT-2:0], subst_bits[0]};
      update_pipe_r  <= {update_pipe_r[CHAIN_LAT-2:0], update};
      busy_pipe_r    <= busy_pipe_nxt;
    end
  end

  assign busy_pipe_nxt = {busy_pipe_r[CHAIN_LAT-2:0], i_capture || i_update};
  assign shift_now     = shift_pipe_r[CHAIN_LAT-1];
  assign replace_now   = replace_pipe_r[CHAIN_LAT-1];

  // TARGET PASSED
  // A substituted target has passed once its last shift is issued, which for
  // a fuse go is the limit. A collected one has passed when its last bit is in
  // the collect register.
  logic [POS_W-1:0] done_r;
  logic [POS_W-1:0] done_next;
  logic [POS_W-1:0] done_nxt;
  logic             passed;
  logic             at_r;

  assign done_next     = done_r + POS_W'(shift_now);
  assign passed        = pending && (subst ? issue_last : (done_next >= stop));
  assign rotation_done = rotating_r && closing_r && (done_r == ROTATION_POS);
  assign done_nxt      = rotation_done ? '0 : done_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r      <= 1'b0;
      at_r           <= 1'b0;
      subst_r        <= 1'b0;
      target_valid_r <= 1'b0;
      done_r         <= '0;
      start_r        <= '0;
      stop_r         <= '0;
      rows_r         <= '0;
      cols_r         <= '0;
      subst_bits_r   <= '0;
    end else begin
      pending_r    <= pending && !passed;
      at_r         <= passed;
      done_r       <= done_nxt;
      subst_r      <= subst;
      start_r      <= start;
      stop_r       <= stop;
      subst_bits_r <= take ? (subst_bits >> 1) : subst_bits;

      if (begin_target) begin
        target_valid_r <= place.valid;
        rows_r         <= place.rows;
        cols_r         <= place.cols;
      end
    end
  end

  // FUSE ANSWERS
  // The answers leave flops, set from the next state, so they read exactly as
  // the state they report and the fuse controller's decode sees no logic here.
  logic fuse_at_r;
  logic fuse_closed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fuse_at_r     <= 1'b0;
      fuse_closed_r <= 1'b0;
    end else begin
      fuse_at_r     <= passed && !host_nxt;
      fuse_closed_r <= rotating_nxt && closing_nxt && (done_nxt == ROTATION_POS) && !host_nxt;
    end
  end

  // BUSY AND ROTATING
  // Both leave flops set from the next state. The commands that sit in the
  // repair controller's command register are not seen here, so that
  // controller adds them to its own view of busy and rotating.
  logic rotating_host_r;
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotating_host_r <= 1'b0;
      busy_r          <= 1'b0;
    end else begin
      rotating_host_r <= rotating_nxt && host_nxt;
      busy_r          <= (rotating_nxt && host_nxt) || (busy_pipe_nxt != '0);
    end
  end

  // SERIAL DATA
  // Every bit that enters the loop register also enters the collect register,
  // so in the cycle after the last bit of a target has arrived the segment sits
  // in its top bits.
  logic         [REPAIR_W-1:0] collect_r;
  logic                        out_r;
  repair_word_t                collected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      collect_r <= '0;
      out_r     <= 1'b0;
    end else if (shift_now) begin
      collect_r <= {i_serial, collect_r[REPAIR_W-1:1]};
      out_r     <= replace_now ? bit_pipe_r[CHAIN_LAT-1] : i_serial;
    end
  end

  assign collected = expand(collect_r, rows_r, cols_r);

  // WINDOW
  logic window_load;

  assign window_load = at_r && host_r && !subst_r && target_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_inst_r <= '0;
      window_r     <= '0;
    end else begin
      if (i_inst_write) begin
        chain_inst_r <= i_wdata[INST_W-1:0];
      end

      if (window_load) begin
        window_r <= collected;
      end else begin
        for (int unsigned w = 0; w < CHAIN_WORDS - 1; w++) begin
          if (i_window_write[w]) window_r[w*REG_DATA_W+:REG_DATA_W] <= i_wdata;
        end
        if (i_window_write[CHAIN_WORDS-1]) begin
          window_r[REPAIR_W-1-:WORD_LAST_W] <= i_wdata[WORD_LAST_W-1:0];
        end
      end
    end
  end

  // CHAIN STATE
  logic valid_r;
  logic captured_r;
  logic window_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= 1'b0;
      captured_r     <= 1'b0;
      window_valid_r <= 1'b0;
    end else begin
      if (i_fuse_clear) begin
        valid_r <= 1'b0;
      end else if (capture || i_fuse_update) begin
        valid_r <= 1'b1;
      end

      if (capture) begin
        captured_r <= 1'b1;
      end else if (update || i_fuse_clear) begin
        captured_r <= 1'b0;
      end

      // The window mirrors the segment of CHAIN_INST only until either changes.
      if (rotation_done && host_r) begin
        window_valid_r <= target_valid_r;
      end else if (host_rotate || i_inst_write || (i_window_write != '0) || capture ||
                   i_fuse_clear || (i_fuse_go && i_fuse_subst)) begin
        window_valid_r <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign o_chain_inst   = chain_inst_r;
  assign o_window       = window_r;
  assign o_window_valid = window_valid_r;
  assign o_captured     = captured_r;
  assign o_valid        = valid_r;
  assign o_rotating     = rotating_host_r;
  assign o_busy         = busy_r;
  assign o_applied      = update_pipe_r[CHAIN_LAT-1];
  assign o_fuse_at      = fuse_at_r;
  assign o_fuse_word    = collected;
  assign o_fuse_closed  = fuse_closed_r;
  assign o_cmd          = cmd;
  assign o_serial       = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned ROTATION_LIMIT = CHAIN_LEN + 16;
  localparam int unsigned COMMAND_LIMIT = 8;
  localparam int unsigned STEP_LIMIT = ROTATION + CHAIN_LAT + 1;

  int unsigned              busy_cycles;
  int unsigned              busy_limit;
  logic                     host_op_r;  // the busy time belongs to a host or hand-over command
  logic                     fuse_rotation;
  int unsigned              step_cycles;
  logic                     went_r;
  logic        [INST_W-1:0] last_target_r;
  logic                     last_subst_r;

  assign fuse_rotation = rotating_r && !host_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_busy) busy_cycles <= 0;
    else busy_cycles <= busy_cycles + 1;

    if (!i_rst_n) host_op_r <= 1'b0;
    else if (i_capture || i_shift || i_replace || i_update) host_op_r <= 1'b1;
    else if (!o_busy) host_op_r <= 1'b0;

    if (i_shift || i_replace) busy_limit <= ROTATION_LIMIT;
    else if (i_capture || i_update) busy_limit <= COMMAND_LIMIT;

    if (!i_rst_n || !(pending_r || (closing_r && !host_r))) step_cycles <= 0;
    else step_cycles <= step_cycles + 1;

    if (!i_rst_n || begin_rotation) went_r <= 1'b0;
    else if (i_fuse_go) went_r <= 1'b1;

    if (i_fuse_go) begin
      last_target_r <= i_fuse_target;
      last_subst_r  <= i_fuse_subst;
    end
  end

  a_busy_from_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rotating == (rotating_r && host_r)) &&
    (o_busy == ((rotating_r && host_r) || (busy_pipe_r != '0))))
  else $error("cmb_chain_ctrl: busy or rotating flop differs from the state");

  a_fuse_answers_from_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fuse_at == (at_r && !host_r)) && (o_fuse_closed == (rotation_done && !host_r)))
  else $error("cmb_chain_ctrl: fuse answer flop differs from the state");

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        i_capture,
        i_shift,
        i_replace,
        i_update,
        i_fuse_clear,
        i_fuse_capture,
        i_fuse_update,
        i_fuse_open,
        i_fuse_go,
        i_fuse_close
      }
  ))
  else $error("cmb_chain_ctrl: two chain commands at once");

  a_rotate_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_shift || i_replace) |-> !(o_busy || rotating_r))
  else $error("cmb_chain_ctrl: SHIFT or REPLACE while the chain is busy");

  // The hand-over issues its update in the cycle after its capture, which the
  // tree delivers in order.
  a_command_outside_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_capture || i_update) |-> !rotating_r)
  else $error("cmb_chain_ctrl: capture or update during a rotation");

  a_update_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update |-> valid_r)
  else $error("cmb_chain_ctrl: UPDATE of chain contents that are not valid");

  a_window_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_inst_write || (i_window_write != '0)) |-> !(o_rotating || host_rotate))
  else $error("cmb_chain_ctrl: window or CHAIN_INST written during a rotation");

  a_valid_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!valid_r ##1 valid_r) |-> $past(
      capture || i_fuse_update
  ))
  else $error("cmb_chain_ctrl: chain valid without a capture or a load");

  a_valid_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r ##1 !valid_r) |-> $past(
      i_fuse_clear
  ))
  else $error("cmb_chain_ctrl: chain valid lost without a clear");

  // Fuse controller handshake
  a_fuse_open_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fuse_open |-> !rotating_r)
  else $error("cmb_chain_ctrl: fuse open during a rotation");

  a_fuse_step_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fuse_clear || i_fuse_capture || i_fuse_update) |-> !rotating_r)
  else $error("cmb_chain_ctrl: fuse clear, capture or update during a rotation");

  a_fuse_go_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fuse_go || i_fuse_close) |-> (fuse_rotation && !closing_r && !pending_r))
  else $error("cmb_chain_ctrl: fuse go or close before the previous step finished");

  a_fuse_target_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fuse_go |-> (32'(i_fuse_target) < NUM_INST))
  else $error("cmb_chain_ctrl: fuse target past the instances");

  a_fuse_target_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fuse_go && went_r) |-> (i_fuse_target > last_target_r))
  else $error("cmb_chain_ctrl: fuse targets of one rotation not in ascending order");

  a_fuse_one_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_fuse_go && went_r) |-> (i_fuse_subst == last_subst_r))
  else $error("cmb_chain_ctrl: substituted and collected targets in one rotation");

  a_fuse_at_after_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_at |-> (subst_r ? (issued_r >= stop_r) : (done_r >= stop_r)))
  else $error("cmb_chain_ctrl: fuse at before the target passed");

  a_fuse_step_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_cycles <= STEP_LIMIT)
  else $error("cmb_chain_ctrl: fuse go or close not answered in time");

  // Rotation
  a_shifts_in_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_issue |-> (issued_r < ROTATION_POS))
  else $error("cmb_chain_ctrl: more shifts than one rotation");

  a_rotation_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rotation_done |-> ((issued_r == ROTATION_POS) && (shift_pipe_r == '0)))
  else $error("cmb_chain_ctrl: rotation ended after a wrong number of shifts");

  a_shift_only_rotating :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (shift_pipe_r != '0) |-> rotating_r)
  else $error("cmb_chain_ctrl: shift outside a rotation");

  a_busy_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_op_r |-> (busy_cycles <= busy_limit))
  else $error("cmb_chain_ctrl: chain busy longer than its bound");
`endif

endmodule
