// Unit testbench for the broadcast fabric latency and alignment.
module tb_ctrl_fabric;
  import cmb_pkg::*;

  localparam int unsigned N = cmb_cfg_pkg::NUM_INST;
  // Tree depth for a fan-out of eight and the return depth, as specified
  localparam int LAT = (N <= 8) ? 1 : 2;
  localparam int RET = 2;
  localparam int CYCLES = 3000;
  localparam int SLOT_W = $bits(slot_t);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  slot_t         slot_in = SLOT_IDLE;
  logic  [N-1:0] mask_in = '0;
  logic          run_in = 1'b1;
  logic  [N-1:0] fail_in = '0;
  logic  [N-1:0] hold_in = '0;
  logic          capture_in = 1'b0;
  slot_t [N-1:0] slot_out;
  logic  [N-1:0] member_out;
  logic  [N-1:0] fail_vec;
  logic          hold;

  cmb_fabric u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_slot        (slot_in),
      .i_grp_mask    (mask_in),
      .i_run_active  (run_in),
      .o_slot        (slot_out),
      .o_member      (member_out),
      .i_fail_flag   (fail_in),
      .i_hold_req    (hold_in),
      .i_capture_hold(capture_in),
      .o_fail_vec    (fail_vec),
      .o_hold        (hold)
  );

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
      if (errors_shown < 10) $display("FAIL %s: %s", case_name, what);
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
  int unsigned rng = 32'h1234_5678;

  function automatic logic [31:0] next_word();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic slot_t random_slot();
    logic [SLOT_W-1:0] bits;
    for (int k = 0; k < SLOT_W; k += 32) bits[k+:32] = next_word();
    return slot_t'(bits);
  endfunction

  slot_t         slot_hist[$];
  logic  [N-1:0] mask_hist[$];
  logic  [N-1:0] fail_hist[$];
  logic  [N-1:0] hold_hist[$];
  logic          capture_hist[$];

  // One cycle: check the outputs against the inputs LAT and RET cycles back,
  // then drive new inputs.
  task automatic step(input bit do_check, input int mask_change_rate);
    @(negedge clk);
    if (do_check) begin
      for (int i = 0; i < N; i++) begin
        check(slot_out[i] == slot_hist[slot_hist.size()-LAT], $sformatf(
              "wrapper %0d slot mismatch", i));
        check(member_out[i] == mask_hist[mask_hist.size()-LAT][i], $sformatf(
              "wrapper %0d member bit mismatch", i));
      end
      check(fail_vec == fail_hist[fail_hist.size()-RET], "fail vector mismatch");
      // The collector's hold enters the root register directly
      check(hold == ((hold_hist[hold_hist.size()-RET] != 0) || capture_hist[capture_hist.size()-1]),
            "hold mismatch");
    end
    slot_in = random_slot();
    if (next_word() % 100 < mask_change_rate) mask_in = N'({next_word(), next_word()});
    if (next_word() % 100 < mask_change_rate) run_in = (next_word() % 4 != 0);
    fail_in = N'({next_word(), next_word()});
    hold_in = (next_word() % 4 == 0) ? N'(1) << (next_word() % N) : '0;
    capture_in = (next_word() % 8 == 0);
    slot_hist.push_back(slot_in);
    mask_hist.push_back(mask_in & {N{run_in}});
    fail_hist.push_back(fail_in);
    hold_hist.push_back(hold_in);
    capture_hist.push_back(capture_in);
  endtask

  initial begin
    repeat (3) @(negedge clk);

    begin_case("outputs idle in reset");
    #1;
    for (int i = 0; i < N; i++) check(slot_out[i] == SLOT_IDLE, "slot idle");
    check(member_out == '0 && fail_vec == '0 && !hold, "member, fail and hold clear");
    end_case();

    begin_case($sformatf("slot and member latency %0d on %0d wrappers", LAT, N));
    rst_n = 1'b1;
    for (int c = 0; c < 4; c++) step(1'b0, 100);
    for (int c = 0; c < CYCLES; c++) step(1'b1, 100);
    end_case();

    begin_case("member bit stays aligned to a group change");
    for (int c = 0; c < CYCLES; c++) step(1'b1, 5);
    end_case();

    begin_case("members only while the run flag is high");
    run_in = 1'b0;
    mask_in = '1;
    repeat (LAT + 1) @(negedge clk);
    #1;
    check(member_out == '0, "member bit without the run flag");
    run_in = 1'b1;
    repeat (LAT) @(negedge clk);
    #1;
    check(member_out == '1, "member bit missing with the run flag");
    slot_hist.delete();
    mask_hist.delete();
    fail_hist.delete();
    hold_hist.delete();
    capture_hist.delete();
    for (int c = 0; c < ((LAT > RET) ? LAT : RET); c++) step(1'b0, 100);
    end_case();

    begin_case("first outputs after reset");
    @(negedge clk);
    rst_n   = 1'b0;
    slot_in = random_slot();
    repeat (2) @(negedge clk);
    #1;
    for (int i = 0; i < N; i++) check(slot_out[i] == SLOT_IDLE, "slot idle in reset");
    check(!hold && fail_vec == '0, "returns clear in reset");
    rst_n = 1'b1;
    slot_hist.delete();
    mask_hist.delete();
    fail_hist.delete();
    hold_hist.delete();
    capture_hist.delete();
    for (int c = 0; c < ((LAT > RET) ? LAT : RET); c++) step(1'b0, 100);
    for (int c = 0; c < 200; c++) step(1'b1, 100);
    end_case();

    begin_case("single hold request from every wrapper");
    hold_in = '0;
    capture_in = 1'b0;
    repeat (3) @(negedge clk);
    for (int i = 0; i < N; i++) begin
      @(negedge clk);
      hold_in = '0;
      hold_in[i] = 1'b1;
      @(negedge clk);
      hold_in = '0;
      #1;
      check(!hold, $sformatf("hold early for wrapper %0d", i));
      @(negedge clk);
      #1;
      check(hold, $sformatf("hold from wrapper %0d after two cycles", i));
      @(negedge clk);
      #1;
      check(!hold, $sformatf("hold from wrapper %0d lasts one cycle", i));
    end
    end_case();

    begin_case("collector hold reaches the root in one cycle");
    hold_in = '0;
    capture_in = 1'b0;
    repeat (3) @(negedge clk);
    capture_in = 1'b1;
    #1;
    check(!hold, "collector hold early");
    @(negedge clk);
    capture_in = 1'b0;
    #1;
    check(hold, "collector hold after one cycle");
    @(negedge clk);
    #1;
    check(!hold, "collector hold lasts one cycle");
    end_case();

    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

  initial begin
    #10000000;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

endmodule
