// Unit testbench for the repair chain: controller, command tree and segments.
module tb_chain;
  import cmb_pkg::*;

  localparam int unsigned N = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned ROW_BITS = 19;
  localparam int unsigned COL_BITS = 9;
  localparam int RANDOM_ROUNDS = 60;

  function automatic int unsigned spare_rows(input int unsigned inst);
    return int'(cmb_cfg_pkg::INST[inst].spare_rows);
  endfunction

  function automatic int unsigned spare_cols(input int unsigned inst);
    return int'(cmb_cfg_pkg::INST[inst].spare_cols);
  endfunction

  function automatic int unsigned chain_length();
    int unsigned length = 0;
    for (int unsigned i = 0; i < N; i++) begin
      length += ROW_BITS * spare_rows(i) + COL_BITS * spare_cols(i);
    end
    return length;
  endfunction

  localparam int unsigned CHAIN_LENGTH = chain_length();
  localparam int unsigned ROTATION_BOUND = CHAIN_LENGTH + 16;  // SHIFT, REPLACE, fuse rotation
  localparam int unsigned COMMAND_BOUND = 8;  // CAPTURE, UPDATE and their o_mem_repair latency

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic                           capture = 1'b0;
  logic                           use_analysis = 1'b0;
  logic                           shift = 1'b0;
  logic                           replace = 1'b0;
  logic                           update = 1'b0;
  logic                           inst_write = 1'b0;
  logic         [CHAIN_WORDS-1:0] window_write = '0;
  logic         [ REG_DATA_W-1:0] wdata = '0;
  logic                           fuse_clear = 1'b0;
  logic                           fuse_capture = 1'b0;
  logic                           fuse_update = 1'b0;
  logic                           fuse_open = 1'b0;
  logic                           fuse_go = 1'b0;
  logic         [     INST_W-1:0] fuse_target = '0;
  repair_word_t                   fuse_word = '0;
  logic                           fuse_subst = 1'b0;
  logic                           fuse_close = 1'b0;
  logic         [     INST_W-1:0] chain_inst;
  repair_word_t                   window;
  logic                           window_valid;
  logic                           captured;
  logic                           chain_valid;
  logic                           rotating;
  logic                           busy;
  logic                           applied_pulse;
  logic                           fuse_at;
  repair_word_t                   fuse_collected;
  logic                           fuse_closed;
  chain_cmd_t                     root_cmd;
  chain_cmd_t   [          N-1:0] seg_cmd;
  logic         [            N:0] serial;
  logic         [          N-1:0] ra_valid = '0;
  ra_verdict_e  [          N-1:0] ra_verdict = {N{RA_NOT_RUN}};
  repair_word_t [          N-1:0] ra_word = '0;
  repair_word_t [          N-1:0] applied;
  logic         [          N-1:0] seg_update;
  repair_word_t [          N-1:0] seg_word;

  // The repair controller's command register, and its view of busy and
  // rotating, which adds the commands held there.
  logic                           capture_cmd;
  logic                           use_analysis_cmd;
  logic                           shift_cmd;
  logic                           replace_cmd;
  logic                           update_cmd;
  logic                           ctrl_rotating;
  logic                           ctrl_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_cmd      <= 1'b0;
      use_analysis_cmd <= 1'b0;
      shift_cmd        <= 1'b0;
      replace_cmd      <= 1'b0;
      update_cmd       <= 1'b0;
    end else begin
      capture_cmd      <= capture;
      use_analysis_cmd <= capture && use_analysis;
      shift_cmd        <= shift;
      replace_cmd      <= replace;
      update_cmd       <= update;
    end
  end

  assign rotating = ctrl_rotating || shift_cmd || replace_cmd;
  assign busy = ctrl_busy || rotating || capture_cmd || update_cmd;

  cmb_chain_ctrl u_ctrl (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_capture     (capture_cmd),
      .i_use_analysis(use_analysis_cmd),
      .i_shift       (shift_cmd),
      .i_replace     (replace_cmd),
      .i_update      (update_cmd),
      .i_inst_write  (inst_write),
      .i_window_write(window_write),
      .i_wdata       (wdata),
      .o_chain_inst  (chain_inst),
      .o_window      (window),
      .o_window_valid(window_valid),
      .o_captured    (captured),
      .o_valid       (chain_valid),
      .o_rotating    (ctrl_rotating),
      .o_busy        (ctrl_busy),
      .o_applied     (applied_pulse),
      .i_fuse_clear  (fuse_clear),
      .i_fuse_capture(fuse_capture),
      .i_fuse_update (fuse_update),
      .i_fuse_open   (fuse_open),
      .i_fuse_go     (fuse_go),
      .i_fuse_target (fuse_target),
      .i_fuse_word   (fuse_word),
      .i_fuse_subst  (fuse_subst),
      .i_fuse_close  (fuse_close),
      .o_fuse_at     (fuse_at),
      .o_fuse_word   (fuse_collected),
      .o_fuse_closed (fuse_closed),
      .o_cmd         (root_cmd),
      .o_serial      (serial[N]),
      .i_serial      (serial[0])
  );

  cmb_chain_tree u_tree (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cmd  (root_cmd),
      .o_cmd  (seg_cmd)
  );

  for (genvar i = 0; i < N; i++) begin : g_inst
    cmb_repair_seg #(
        .INST_IDX(i)
    ) u_seg (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_cmd       (seg_cmd[i]),
        .i_serial    (serial[i+1]),
        .o_serial    (serial[i]),
        .i_ra_valid  (ra_valid[i]),
        .i_ra_verdict(ra_verdict[i]),
        .i_ra_word   (ra_word[i]),
        .i_applied   (applied[i]),
        .o_update    (seg_update[i]),
        .o_word      (seg_word[i])
    );

    // Applied repair register of the wrapper, cleared only at power-on
    always_ff @(posedge clk) begin
      if (!por_n) applied[i] <= '0;
      else if (seg_update[i]) applied[i] <= seg_word[i];
    end
  end

  // CASE BOOKKEEPING
  int    n_pass = 0;
  int    n_fail = 0;
  bit    case_ok;
  string case_name;
  int    errors_shown = 0;

  task automatic begin_case(input string name);
    case_name = name;
    case_ok   = 1'b1;
  endtask

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      if (errors_shown < 20) $display("FAIL %s: %s", case_name, what);
      errors_shown++;
      case_ok = 1'b0;
    end
  endtask

  task automatic end_case();
    if (case_ok) n_pass++;
    else n_fail++;
    $display("%s %s", case_ok ? "PASS" : "FAIL", case_name);
  endtask

  // STIMULUS
  int unsigned rng = 32'h2468_ACE1;

  function automatic logic [31:0] next_word();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic repair_word_t random_word();
    logic [REPAIR_W-1:0] bits;
    for (int k = 0; k < REPAIR_W; k += 32) bits[k+:32] = next_word();
    return repair_word_t'(bits);
  endfunction

  // REFERENCE
  // The chain as one word per instance, holding only the instance's spares
  repair_word_t model_seg    [N];
  logic         model_valid;
  repair_word_t model_window;

  function automatic repair_word_t spares_only(input repair_word_t word, input int unsigned inst);
    repair_word_t kept = '0;
    for (int unsigned k = 0; k < spare_rows(inst); k++) kept.rows[k] = word.rows[k];
    for (int unsigned k = 0; k < spare_cols(inst); k++) kept.cols[k] = word.cols[k];
    return kept;
  endfunction

  task automatic check_chain(input string what);
    for (int i = 0; i < N; i++) begin
      check(seg_word[i] == model_seg[i], $sformatf(
            "%s: segment %0d is %h, expected %h", what, i, seg_word[i], model_seg[i]));
    end
    check(chain_valid == model_valid, $sformatf("%s: chain valid %0b", what, chain_valid));
  endtask

  function automatic void clear_model();
    for (int i = 0; i < N; i++) model_seg[i] = '0;
    model_valid = 1'b0;
  endfunction

  // COMMANDS
  // Each task drives its input for one cycle from a falling edge and returns
  // the number of cycles that busy stays high after the accepting edge.
  int busy_cycles;
  int answer_cycles;
  int update_latency;

  task automatic count_busy();
    busy_cycles = 0;
    while (busy) begin
      busy_cycles++;
      @(negedge clk);
    end
  endtask

  task automatic wait_idle();
    @(negedge clk);
    count_busy();
  endtask

  // One-cycle strobe from a falling edge
  task automatic strobe(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic do_capture(input bit with_analysis);
    @(negedge clk);
    capture      = 1'b1;
    use_analysis = with_analysis;
    @(negedge clk);
    capture      = 1'b0;
    use_analysis = 1'b0;
    count_busy();
  endtask

  task automatic do_update();
    repair_word_t [N-1:0] old_applied;
    @(negedge clk);
    old_applied = applied;
    update = 1'b1;
    @(negedge clk);
    update = 1'b0;
    busy_cycles = 0;
    update_latency = 0;
    for (int c = 1; c <= 2 * COMMAND_BOUND; c++) begin
      if (busy) busy_cycles++;
      if (update_latency == 0 && applied != old_applied) update_latency = c;
      @(negedge clk);
    end
  endtask

  task automatic write_inst(input int unsigned inst);
    @(negedge clk);
    inst_write = 1'b1;
    wdata = REG_DATA_W'(inst);
    @(negedge clk);
    inst_write = 1'b0;
  endtask

  task automatic write_window(input repair_word_t word);
    for (int w = 0; w < CHAIN_WORDS; w++) begin
      @(negedge clk);
      window_write = '0;
      window_write[w] = 1'b1;
      wdata = REG_DATA_W'(word >> (w * REG_DATA_W));
    end
    @(negedge clk);
    window_write = '0;
  endtask

  task automatic do_rotate(input bit with_replace);
    @(negedge clk);
    shift   = !with_replace;
    replace = with_replace;
    @(negedge clk);
    shift   = 1'b0;
    replace = 1'b0;
    count_busy();
  endtask

  // Fuse controller side. The wait counts the cycles from a go or close up to
  // its answer, as the fuse controller spends them. Its clear, capture and
  // update do not show in busy, so the bench waits out the tree before it
  // looks at the segments.
  task automatic fuse_settle();
    repeat (CHAIN_LAT) @(negedge clk);
  endtask

  task automatic fuse_clear_chain();
    strobe(fuse_clear);
    fuse_settle();
    clear_model();
  endtask

  task automatic fuse_do_go(input int unsigned target, input repair_word_t word, input bit subst);
    @(negedge clk);
    fuse_go       = 1'b1;
    fuse_target   = INST_W'(target);
    fuse_word     = word;
    fuse_subst    = subst;
    answer_cycles = 1;
    @(negedge clk);
    fuse_go   = 1'b0;
    fuse_word = random_word();
    while (!fuse_at && answer_cycles <= 2 * ROTATION_BOUND) begin
      answer_cycles++;
      @(negedge clk);
    end
  endtask

  task automatic fuse_do_close();
    @(negedge clk);
    fuse_close = 1'b1;
    answer_cycles = 1;
    @(negedge clk);
    fuse_close = 1'b0;
    while (!fuse_closed && answer_cycles <= 2 * ROTATION_BOUND) begin
      answer_cycles++;
      @(negedge clk);
    end
  endtask

  // Analysis results with every verdict and valid state. The analysis holds
  // its word while valid, so a new result follows a cycle without one.
  task automatic random_analysis();
    @(negedge clk);
    ra_valid   = '0;
    ra_verdict = {N{RA_NOT_RUN}};
    ra_word    = '0;
    @(negedge clk);
    for (int i = 0; i < N; i++) begin
      ra_valid[i]   = next_word() % 4 != 0;
      ra_verdict[i] = ra_verdict_e'(ra_valid[i] ? next_word() % 3 : 3);
      ra_word[i]    = random_word();
    end
  endtask

  function automatic bit takes_merged(input int i);
    return ra_valid[i] && ((ra_verdict[i] == RA_CLEAN) || (ra_verdict[i] == RA_REPAIRABLE));
  endfunction

  // Ascending random subset of the instances
  task automatic random_targets(output int unsigned targets[$]);
    targets.delete();
    for (int unsigned i = 0; i < N; i++) begin
      if (next_word() % 3 == 0) targets.push_back(i);
    end
  endtask

  // Figures, the largest seen
  int max_capture_busy = 0;
  int max_update_busy = 0;
  int max_update_latency = 0;
  int max_rotate_busy = 0;
  int max_load_wait = 0;
  int max_program_wait = 0;

  task automatic capture_case(input bit with_analysis);
    random_analysis();
    do_capture(with_analysis);
    for (int i = 0; i < N; i++) begin
      model_seg[i] = spares_only((with_analysis && takes_merged(i)) ? ra_word[i] : applied[i], i);
    end
    model_valid = 1'b1;
    check_chain(with_analysis ? "CAPTURE with analysis" : "CAPTURE without analysis");
    check(captured, "captured not set");
    check(busy_cycles <= COMMAND_BOUND, $sformatf("CAPTURE busy %0d cycles", busy_cycles));
    if (busy_cycles > max_capture_busy) max_capture_busy = busy_cycles;
  endtask

  task automatic update_case();
    do_update();
    for (int i = 0; i < N; i++) begin
      check(applied[i] == model_seg[i], $sformatf(
            "UPDATE: instance %0d applied %h, expected %h", i, applied[i], model_seg[i]));
    end
    check(!captured, "captured still set after UPDATE");
    check(busy_cycles <= COMMAND_BOUND, $sformatf("UPDATE busy %0d cycles", busy_cycles));
    if (busy_cycles > max_update_busy) max_update_busy = busy_cycles;
    if (update_latency > max_update_latency) max_update_latency = update_latency;
    check_chain("after UPDATE");
  endtask

  task automatic shift_case(input int unsigned inst);
    write_inst(inst);
    check(!window_valid, "window flag kept over a CHAIN_INST write");
    do_rotate(1'b0);
    if (inst < N) model_window = model_seg[inst];
    check(window == model_window, $sformatf(
          "SHIFT of instance %0d: window %h, expected %h", inst, window, model_window));
    check(window_valid == (inst < N), $sformatf("SHIFT of %0d: window flag", inst));
    check(busy_cycles <= ROTATION_BOUND, $sformatf("SHIFT busy %0d cycles", busy_cycles));
    if (busy_cycles > max_rotate_busy) max_rotate_busy = busy_cycles;
    check_chain($sformatf("after SHIFT of %0d", inst));
  endtask

  task automatic replace_case(input int unsigned inst);
    model_window = random_word();
    write_inst(inst);
    write_window(model_window);
    do_rotate(1'b1);
    if (inst < N) model_seg[inst] = spares_only(model_window, inst);
    check(window == model_window, "REPLACE changed the window");
    check(busy_cycles <= ROTATION_BOUND, $sformatf("REPLACE busy %0d cycles", busy_cycles));
    if (busy_cycles > max_rotate_busy) max_rotate_busy = busy_cycles;
    check_chain($sformatf("after REPLACE of %0d", inst));
  endtask

  // Close of a fuse rotation, its wait against the bound, and the chain after it
  task automatic close_rotation(input string kind, input int records, input int waited,
                                inout int max_wait);
    int wait_total = waited;
    fuse_do_close();
    check(fuse_closed, "no answer to the close");
    wait_total += answer_cycles;
    check(wait_total <= ROTATION_BOUND, $sformatf(
          "%s rotation of %0d records waited %0d cycles", kind, records, wait_total));
    if (wait_total > max_wait) max_wait = wait_total;
    wait_idle();
    check_chain($sformatf("after a %s rotation of %0d records", kind, records));
  endtask

  // One fuse segment streamed into the chain
  task automatic load_case(input bit clear_first);
    int unsigned  targets    [$];
    int           wait_total;
    repair_word_t word;
    random_targets(targets);
    if (clear_first) begin
      fuse_clear_chain();
      check(!captured, "captured kept over a fuse clear");
    end
    strobe(fuse_open);
    wait_total = 0;
    foreach (targets[t]) begin
      word = random_word();
      fuse_do_go(targets[t], word, 1'b1);
      check(fuse_at, $sformatf("no answer to the go of instance %0d", targets[t]));
      wait_total += answer_cycles;
      model_seg[targets[t]] = spares_only(word, targets[t]);
      repeat (next_word() % 3) @(negedge clk);
    end
    close_rotation("load", targets.size(), wait_total, max_load_wait);
  endtask

  task automatic program_case();
    int unsigned targets    [$];
    int          wait_total;
    random_analysis();
    strobe(fuse_capture);
    for (int i = 0; i < N; i++)
      model_seg[i] = spares_only(takes_merged(i) ? ra_word[i] : applied[i], i);
    model_valid = 1'b1;
    random_targets(targets);
    strobe(fuse_open);
    wait_total = 0;
    foreach (targets[t]) begin
      fuse_do_go(targets[t], random_word(), 1'b0);
      check(fuse_at, $sformatf("no answer to the go of instance %0d", targets[t]));
      check(fuse_collected == model_seg[targets[t]], $sformatf(
            "PROGRAM collected %h for instance %0d, expected %h",
            fuse_collected,
            targets[t],
            model_seg[targets[t]]
            ));
      wait_total += answer_cycles;
      repeat (next_word() % 4) @(negedge clk);
    end
    close_rotation("program", targets.size(), wait_total, max_program_wait);
  endtask

  initial begin
    repeat (3) @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    clear_model();
    model_window = '0;

    begin_case($sformatf("chain of %0d bits on %0d instances idle after reset", CHAIN_LENGTH, N));
    @(negedge clk);
    check(!busy && !rotating && !captured && !window_valid, "status after reset");
    check_chain("after reset");
    end_case();

    begin_case("CAPTURE with analysis, UPDATE, CAPTURE without analysis");
    capture_case(1'b1);
    update_case();
    capture_case(1'b0);
    capture_case(1'b1);
    update_case();
    end_case();

    begin_case("SHIFT of every instance and of the numbers past the last");
    for (int unsigned i = 0; i < MAX_INST; i++) shift_case(i);
    end_case();

    begin_case("REPLACE of every instance and of the numbers past the last");
    for (int unsigned i = 0; i < MAX_INST; i++) begin
      replace_case(i);
      shift_case(i);
    end
    end_case();

    begin_case("fuse load rotations, UPDATE at the end");
    load_case(1'b1);
    load_case(1'b0);
    strobe(fuse_update);
    fuse_settle();
    model_valid = 1'b1;
    wait_idle();
    for (int i = 0; i < N; i++) check(applied[i] == model_seg[i], $sformatf("load applied %0d", i));
    check_chain("after the load update");
    end_case();

    begin_case("fuse rotation without records");
    strobe(fuse_open);
    fuse_do_close();
    check(fuse_closed, "no answer to the close");
    wait_idle();
    check_chain("after an empty rotation");
    end_case();

    begin_case("fuse load of every instance in one rotation");
    fuse_clear_chain();
    strobe(fuse_open);
    for (int unsigned i = 0; i < N; i++) begin
      repair_word_t word = random_word();
      fuse_do_go(i, word, 1'b1);
      model_seg[i] = spares_only(word, i);
    end
    fuse_do_close();
    wait_idle();
    check_chain("after the full load");
    end_case();

    begin_case("PROGRAM rotations collect the captured words");
    for (int r = 0; r < 8; r++) program_case();
    end_case();

    begin_case("random command sequences");
    for (int r = 0; r < RANDOM_ROUNDS; r++) begin
      unique case (next_word() % 7)
        0: capture_case(next_word() % 2 == 0);
        1: if (model_valid) update_case();
        2: shift_case(next_word() % MAX_INST);
        3: replace_case(next_word() % MAX_INST);
        4: load_case(next_word() % 2 == 0);
        5: program_case();
        default: begin
          fuse_clear_chain();
          wait_idle();
          check_chain("after a fuse clear");
        end
      endcase
    end
    end_case();

    begin_case("core reset in mid-rotation clears the chain and keeps the applied repair");
    begin
      repair_word_t [N-1:0] kept;
      kept = applied;
      strobe(shift);
      repeat (1 + next_word() % (CHAIN_LENGTH + 2)) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      clear_model();
      @(negedge clk);
      check(!busy && !rotating, "chain busy after reset");
      check(applied == kept, "applied repair changed by core reset");
      check_chain("after reset in mid-rotation");
      shift_case(0);
    end
    end_case();

    $display("FIGURES chain %0d bits: CAPTURE busy %0d, UPDATE busy %0d, o_mem_repair after %0d",
             CHAIN_LENGTH, max_capture_busy, max_update_busy, max_update_latency);
    $display("FIGURES SHIFT/REPLACE busy %0d, load rotation wait %0d, program rotation wait %0d",
             max_rotate_busy, max_load_wait, max_program_wait);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

endmodule
