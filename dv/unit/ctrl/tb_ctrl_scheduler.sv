// Unit testbench for the scheduler against a greedy grouping model.
module tb_ctrl_scheduler;
  import cmb_pkg::*;

  localparam int unsigned N = cmb_cfg_pkg::NUM_INST;
  localparam int SEED = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [       N-1:0] inst_sel = '1;
  logic [BUDGET_W-1:0] budget = 16'hFFFF;
  logic                run_start = 1'b0;
  logic                run_active = 1'b0;
  logic                grp_next = 1'b0;
  logic                grp_valid;
  logic [       N-1:0] grp_mask;
  logic [ DEPTH_W-1:0] grp_depth_max;
  logic [    AW_W-1:0] grp_aw_max;
  logic                grp_last;
  logic                grp_empty;
  logic [       N-1:0] overweight;
  logic [       N-1:0] test_mode;

  cmb_scheduler u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_inst_sel     (inst_sel),
      .i_toggle_budget(budget),
      .i_run_start    (run_start),
      .i_rewind       (1'b0),
      .i_run_active   (run_active),
      .i_grp_next     (grp_next),
      .o_grp_valid    (grp_valid),
      .o_grp_mask     (grp_mask),
      .o_grp_depth_max(grp_depth_max),
      .o_grp_aw_max   (grp_aw_max),
      .o_grp_last     (grp_last),
      .o_grp_empty    (grp_empty),
      .o_overweight   (overweight),
      .o_test_mode    (test_mode)
  );

  // REFERENCE MODEL
  typedef struct {
    logic [N-1:0] mask;
    int           depth;
    int           aw;
  } group_t;

  function automatic int field_width(input int count);
    int w = 0;
    while ((1 << w) < count) w++;
    return w;
  endfunction

  function automatic int inst_aw(input int i);
    return field_width(int'(cmb_cfg_pkg::INST[i].banks)) + field_width(
        int'(cmb_cfg_pkg::INST[i].rows)) + field_width(int'(cmb_cfg_pkg::INST[i].colmux));
  endfunction

  // Scan the remaining instances in order and take each that still fits. The
  // lowest remaining instance is taken even when it alone is over budget, and
  // then nothing else joins it.
  function automatic void model_groups(input logic [N-1:0] sel, input int limit,
                                       ref group_t groups[$]);
    logic [N-1:0] left = sel;
    groups.delete();
    while (left != 0) begin
      group_t g;
      int sum = 0;
      bit first = 1'b1;
      g.mask = '0;
      g.depth = 0;
      g.aw = 0;
      for (int i = 0; i < N; i++) begin
        int w = int'(cmb_cfg_pkg::INST[i].weight);
        if (!left[i]) continue;
        if (first && w > limit) begin
          g.mask[i] = 1'b1;
          g.depth = int'(cmb_cfg_pkg::INST[i].depth);
          g.aw = inst_aw(i);
          break;
        end
        first = 1'b0;
        if (sum + w <= limit) begin
          sum += w;
          g.mask[i] = 1'b1;
          if (int'(cmb_cfg_pkg::INST[i].depth) > g.depth)
            g.depth = int'(cmb_cfg_pkg::INST[i].depth);
          if (inst_aw(i) > g.aw) g.aw = inst_aw(i);
        end
      end
      left &= ~g.mask;
      groups.push_back(g);
    end
  endfunction

  // CASE BOOKKEEPING
  int    n_pass = 0;
  int    n_fail = 0;
  bit    case_ok;
  string case_name;

  task automatic begin_case(input string name);
    case_name = name;
    case_ok   = 1'b1;
  endtask

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      if (case_ok) $display("FAIL %s: %s", case_name, what);
      case_ok = 1'b0;
    end
  endtask

  task automatic end_case();
    if (case_ok) n_pass++;
    else n_fail++;
    $display("%s %s", case_ok ? "PASS" : "FAIL", case_name);
  endtask

  // DRIVER
  int rng = SEED;

  function automatic int next_random(input int range);
    rng = rng * 1103515245 + 12345;
    return int'((unsigned'(rng) >> 8) % unsigned'(range));
  endfunction

  task automatic wait_valid(input int bound, output int waited);
    waited = 0;
    #1;
    while (!grp_valid && waited < bound) begin
      @(negedge clk);
      #1;
      waited++;
    end
  endtask

  // One run as the sequencer sees it: take each group when valid, run it for
  // some cycles, ask for the next one until the last.
  task automatic run_and_check(input int max_group_len, input bit start_at_once,
                               input int fixed_len = -1);
    group_t groups[$];
    int waited;
    int hold;
    model_groups(inst_sel, int'(budget), groups);
    @(negedge clk);
    if (!start_at_once) begin
      wait_valid(N + 4, waited);
      check(grp_valid, "first group formed while idle");
      check(waited <= N + 2, $sformatf("first group took %0d cycles", waited));
    end
    run_start  = 1'b1;
    run_active = 1'b1;
    @(negedge clk);
    run_start = 1'b0;
    check(test_mode == inst_sel, "test mode for the selection during the run");
    for (int k = 0; k < groups.size(); k++) begin
      wait_valid(N + 4, waited);
      check(grp_valid, $sformatf("group %0d valid", k));
      check(grp_mask == groups[k].mask, $sformatf(
            "group %0d mask %h, expected %h", k, grp_mask, groups[k].mask));
      check(int'(grp_depth_max) == groups[k].depth, $sformatf(
            "group %0d depth %0d, expected %0d", k, grp_depth_max, groups[k].depth));
      check(int'(grp_aw_max) == groups[k].aw, $sformatf(
            "group %0d aw %0d, expected %0d", k, grp_aw_max, groups[k].aw));
      check(grp_last == (k == groups.size() - 1), $sformatf("group %0d last flag", k));
      check(!grp_empty, "selection not empty");
      hold = fixed_len >= 0 ? fixed_len : next_random(max_group_len + 1);
      repeat (hold) @(negedge clk);
      if (k != groups.size() - 1) begin
        grp_next = 1'b1;
        @(negedge clk);
        grp_next = 1'b0;
      end
    end
    repeat (2) @(negedge clk);
    run_active = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(test_mode == '0, "test mode off after the run");
    #1;
    check(grp_valid && grp_mask == groups[0].mask, "first group ready again after the run");
  endtask

  function automatic logic [N-1:0] expected_overweight(input logic [N-1:0] sel, input int limit);
    logic [N-1:0] result = '0;
    for (int i = 0; i < N; i++) result[i] = sel[i] && (int'(cmb_cfg_pkg::INST[i].weight) > limit);
    return result;
  endfunction

  task automatic set_config(input logic [N-1:0] sel, input logic [BUDGET_W-1:0] limit);
    @(negedge clk);
    inst_sel = sel;
    budget   = limit;
  endtask

  // TESTS
  int budgets[$] = '{65535, 0, 1, 2, 3, 5, 8, 10, 12, 16, 20, 24, 30, 40, 64};

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    begin_case("reset selection, all instances, budget 0xFFFF");
    run_and_check(20, 1'b0);
    end_case();

    foreach (budgets[b]) begin
      begin_case($sformatf("all instances, budget %0d", budgets[b]));
      set_config('1, BUDGET_W'(budgets[b]));
      repeat (2) @(negedge clk);
      check(overweight == expected_overweight('1, budgets[b]), "overweight flags");
      run_and_check(30, 1'b0);
      // a second run with unchanged registers sees the same groups at once
      run_and_check(3, 1'b0);
      end_case();
    end

    for (int t = 0; t < 40; t++) begin
      logic [N-1:0] sel;
      int limit;
      for (int i = 0; i < N; i++) sel[i] = next_random(3) != 0;
      if (sel == '0) sel[next_random(N)] = 1'b1;
      limit = next_random(4) == 0 ? next_random(4) : next_random(60);
      begin_case($sformatf("random selection %h, budget %0d", sel, limit));
      set_config(sel, BUDGET_W'(limit));
      repeat (2) @(negedge clk);
      check(overweight == expected_overweight(sel, limit), "overweight flags");
      run_and_check(t % 2 == 0 ? 2 : 25, t % 3 == 0);
      end_case();
    end

    // Every offset between a group change and the end of the next formation pass
    for (int len = 0; len <= N + 4; len++) begin
      begin_case($sformatf("group change %0d cycles after the group is taken", len));
      set_config('1, 16'd10);
      run_and_check(0, 1'b0, len);
      end_case();
    end

    begin_case("start while the first group is still forming");
    set_config('1, 16'd7);
    run_and_check(5, 1'b1);
    end_case();

    begin_case("empty selection");
    set_config('0, 16'd100);
    repeat (N + 4) @(negedge clk);
    check(grp_empty && !grp_valid, "empty flag, no group");
    check(overweight == '0, "no overweight flags");
    set_config('1, 16'hFFFF);
    repeat (3) @(negedge clk);
    check(!grp_empty, "empty flag clears");
    end_case();

    begin_case("reset while forming");
    set_config('1, 16'd9);
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(!grp_valid, "no group in the first cycle after reset");
    run_and_check(10, 1'b0);
    end_case();

    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

  initial begin
    #5000000;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

endmodule
