// Unit testbench of the TAP and the register bridge.
module tb_tap;

  // CLOCKS
  localparam int unsigned TCK_HALF = 10000;  // 50 MHz
  localparam int unsigned CLK_HALF = 1111;  // 450 MHz, not an integer ratio to TCK
  localparam int unsigned TCK_PERIOD = 2 * TCK_HALF;
  localparam logic [31:0] TB_IDCODE = 32'h5A6B_7C8D;

  // JTAG STATES, customary 1149.1 encoding
  localparam bit [3:0] S_EXIT2_DR = 4'h0;
  localparam bit [3:0] S_EXIT1_DR = 4'h1;
  localparam bit [3:0] S_SHIFT_DR = 4'h2;
  localparam bit [3:0] S_PAUSE_DR = 4'h3;
  localparam bit [3:0] S_SELECT_IR = 4'h4;
  localparam bit [3:0] S_UPDATE_DR = 4'h5;
  localparam bit [3:0] S_CAPTURE_DR = 4'h6;
  localparam bit [3:0] S_SELECT_DR = 4'h7;
  localparam bit [3:0] S_EXIT2_IR = 4'h8;
  localparam bit [3:0] S_EXIT1_IR = 4'h9;
  localparam bit [3:0] S_SHIFT_IR = 4'hA;
  localparam bit [3:0] S_PAUSE_IR = 4'hB;
  localparam bit [3:0] S_IDLE = 4'hC;
  localparam bit [3:0] S_UPDATE_IR = 4'hD;
  localparam bit [3:0] S_CAPTURE_IR = 4'hE;
  localparam bit [3:0] S_RESET = 4'hF;

  // INSTRUCTIONS AND DATA REGISTER LAYOUT
  localparam bit [3:0] INS_IDCODE = 4'h1;
  localparam bit [3:0] INS_REGACC = 4'h8;
  localparam bit [3:0] INS_BYPASS = 4'hF;
  localparam int unsigned DR_W = 44;
  localparam int unsigned CMD_VALID = 43;
  localparam int unsigned CMD_WRITE = 42;
  localparam int unsigned RSP_PENDING = 36;
  localparam int unsigned RSP_MET_RESET = 35;
  localparam int unsigned RSP_CORE_RESET = 34;
  localparam int unsigned RSP_ERROR = 33;
  localparam int unsigned RSP_DONE = 32;
  localparam bit [43:0] CORE_RESET_BIT = 44'(1) << RSP_CORE_RESET;

  // REGISTER SPACE OF THE RESPONDER
  localparam bit [9:0] RO_LAST = 10'h00F;  // writes below and here are refused
  localparam bit [9:0] UNMAPPED_FIRST = 10'h300;

  // DUT SIGNALS
  logic        tck;
  logic        tms;
  logic        tdi;
  logic        trst_n;
  logic        tdo;
  logic        tdo_en;
  logic        clk;
  logic        rst_pin_n;
  logic        por_pin_n;
  logic        core_rst_raw_n;
  logic        core_rst_n;
  logic        req;
  logic        req_write;
  logic [ 9:0] req_addr;
  logic [31:0] req_wdata;
  logic        gnt;
  logic        ack;
  logic [31:0] ack_rdata;
  logic        ack_err;

  assign core_rst_raw_n = rst_pin_n && por_pin_n;

  cmb_rst_sync u_core_rst_sync (
      .i_clk  (clk),
      .i_rst_n(core_rst_raw_n),
      .o_rst_n(core_rst_n)
  );

  cmb_tap_access #(
      .IDCODE(TB_IDCODE)
  ) dut (
      .i_tck      (tck),
      .i_tms      (tms),
      .i_tdi      (tdi),
      .i_trst_n   (trst_n),
      .o_tdo      (tdo),
      .o_tdo_en   (tdo_en),
      .i_clk      (clk),
      .i_rst_n    (core_rst_n),
      .i_rst_pin_n(rst_pin_n),
      .i_por_pin_n(por_pin_n),
      .o_req      (req),
      .o_req_write(req_write),
      .o_req_addr (req_addr),
      .o_req_wdata(req_wdata),
      .i_gnt      (gnt),
      .i_ack      (ack),
      .i_ack_rdata(ack_rdata),
      .i_ack_err  (ack_err)
  );

  // RANDOM NUMBERS
  // Separate xorshift generators, so the host sequence does not depend on how
  // many core cycles the responder has run.
  bit [31:0] rng_host;
  bit [31:0] rng_resp;

  function automatic bit [31:0] xorshift(ref bit [31:0] s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  function automatic int unsigned host_range(int unsigned lo, int unsigned hi);
    return lo + (xorshift(rng_host) % (hi - lo + 1));
  endfunction

  // CORE CLOCK
  int unsigned phase_ps;

  bit clk_hold;  // stops the core clock low, as a clock gate would

  initial begin
    clk = 1'b0;
    #(phase_ps + 1);
    forever begin
      #(CLK_HALF);
      if (!clk_hold || clk) clk = ~clk;
    end
  end

  // REGISTER FILE RESPONDER
  typedef struct {
    bit        write;
    bit [9:0]  addr;
    bit [31:0] wdata;
    bit [31:0] rdata;
    bit        err;
  } access_t;

  bit          [31:0] regs      [1024];
  access_t            perf_log  [   $];
  int unsigned        delay_min;
  int unsigned        delay_max;
  int unsigned        req_age;
  int unsigned        cur_delay;

  assign gnt = core_rst_n && req && (req_age >= cur_delay);

  always @(posedge clk) begin
    access_t a;
    if (!core_rst_n) begin
      req_age <= 0;
      ack     <= 1'b0;
      ack_err <= 1'b0;
    end else begin
      ack       <= 1'b0;
      ack_err   <= 1'b0;
      ack_rdata <= xorshift(rng_resp);
      if (gnt) begin
        a.write = req_write;
        a.addr  = req_addr;
        a.wdata = req_wdata;
        a.err   = (req_addr >= UNMAPPED_FIRST) || (req_write && req_addr <= RO_LAST);
        a.rdata = (req_write || a.err) ? 32'h0 : regs[req_addr];
        if (req_write && !a.err) regs[req_addr] = req_wdata;
        perf_log.push_back(a);
        ack       <= 1'b1;
        ack_err   <= a.err;
        ack_rdata <= a.rdata;
        req_age   <= 0;
      end else if (req) begin
        req_age <= req_age + 1;
      end else begin
        req_age <= 0;
      end
    end
    if (gnt || !req) begin
      cur_delay <= delay_min + (xorshift(rng_resp) % (delay_max - delay_min + 1));
    end
  end

  // REQUEST WATCH
  bit watch_no_req;
  int unsigned req_violations;

  always @(posedge clk) begin
    if (watch_no_req && req !== 1'b0) req_violations++;
  end

  // COVER POINTS
  // A command held until ack falls, and a new request meeting a dropped access
  int unsigned cover_wait_ack_low;
  int unsigned cover_new_req_on_dropped;

  always @(posedge tck) begin
    if (dut.u_bridge_tck.pending_r && !dut.u_bridge_tck.req_r && dut.u_bridge_tck.ack_seen) begin
      cover_wait_ack_low++;
    end
  end

  always @(posedge clk) begin
    if (req && dut.u_bridge_core.dropped_r && dut.u_bridge_core.req_seen) begin
      cover_new_req_on_dropped++;
    end
  end

  // Commands taken by the TCK side
  int unsigned accepts;

  always @(posedge tck) begin
    if (dut.u_bridge_tck.accept) accepts++;
  end

  // The core latching a command whose request TRST has already taken down
  int unsigned cover_start_after_drop;

  always @(posedge clk) begin
    if (core_rst_n && dut.u_bridge_core.start && !dut.tck_req) cover_start_after_drop++;
  end

  // TAP STATE MODEL
  bit [3:0] next_tbl[16][2];
  string state_name[16];
  bit [3:0] exp_state;
  bit visited[16];
  bit arc_seen[16][2];
  int unsigned state_errors;
  int unsigned tdo_en_errors;
  int unsigned state_checks;

  initial begin
    next_tbl[S_RESET] = '{S_IDLE, S_RESET};
    next_tbl[S_IDLE] = '{S_IDLE, S_SELECT_DR};
    next_tbl[S_SELECT_DR] = '{S_CAPTURE_DR, S_SELECT_IR};
    next_tbl[S_CAPTURE_DR] = '{S_SHIFT_DR, S_EXIT1_DR};
    next_tbl[S_SHIFT_DR] = '{S_SHIFT_DR, S_EXIT1_DR};
    next_tbl[S_EXIT1_DR] = '{S_PAUSE_DR, S_UPDATE_DR};
    next_tbl[S_PAUSE_DR] = '{S_PAUSE_DR, S_EXIT2_DR};
    next_tbl[S_EXIT2_DR] = '{S_SHIFT_DR, S_UPDATE_DR};
    next_tbl[S_UPDATE_DR] = '{S_IDLE, S_SELECT_DR};
    next_tbl[S_SELECT_IR] = '{S_CAPTURE_IR, S_RESET};
    next_tbl[S_CAPTURE_IR] = '{S_SHIFT_IR, S_EXIT1_IR};
    next_tbl[S_SHIFT_IR] = '{S_SHIFT_IR, S_EXIT1_IR};
    next_tbl[S_EXIT1_IR] = '{S_PAUSE_IR, S_UPDATE_IR};
    next_tbl[S_PAUSE_IR] = '{S_PAUSE_IR, S_EXIT2_IR};
    next_tbl[S_EXIT2_IR] = '{S_SHIFT_IR, S_UPDATE_IR};
    next_tbl[S_UPDATE_IR] = '{S_IDLE, S_SELECT_DR};
    state_name = '{
        "Exit2-DR",
        "Exit1-DR",
        "Shift-DR",
        "Pause-DR",
        "Select-IR-Scan",
        "Update-DR",
        "Capture-DR",
        "Select-DR-Scan",
        "Exit2-IR",
        "Exit1-IR",
        "Shift-IR",
        "Pause-IR",
        "Run-Test/Idle",
        "Update-IR",
        "Capture-IR",
        "Test-Logic-Reset"
    };
  end

  always @(negedge trst_n) exp_state = S_RESET;

  function automatic bit [3:0] dut_state();
    return 4'(dut.u_ctrl.state_r);
  endfunction

  // TEST BOOKKEEPING
  int unsigned tests_passed;
  int unsigned tests_failed;
  int unsigned test_errors;
  string test_name;

  task automatic test_begin(input string name);
    test_name   = name;
    test_errors = 0;
  endtask

  task automatic expect_that(input bit cond, input string msg);
    if (!cond) begin
      test_errors++;
      if (test_errors <= 8) $display("  %s: %s", test_name, msg);
    end
  endtask

  task automatic test_end();
    if (test_errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // JTAG HOST
  task automatic tck_cycle(input bit tms_v, input bit tdi_v, output bit tdo_v);
    bit [3:0] nxt;
    tms = tms_v;
    tdi = tdi_v;
    #(TCK_HALF);
    tdo_v = tdo;
    if (trst_n && (tdo_en !== (exp_state == S_SHIFT_DR || exp_state == S_SHIFT_IR))) begin
      tdo_en_errors++;
    end
    if (trst_n) begin
      arc_seen[exp_state][tms_v] = 1'b1;
      nxt = next_tbl[exp_state][tms_v];
    end else begin
      nxt = S_RESET;
    end
    tck = 1'b1;
    exp_state = nxt;
    visited[nxt] = 1'b1;
    #1;
    state_checks++;
    if (dut_state() != exp_state) begin
      state_errors++;
      if (state_errors <= 5) begin
        $display("  state mismatch at %0t: model %s, design %s", $time, state_name[exp_state],
                 state_name[dut_state()]);
      end
    end
    #(TCK_HALF - 1);
    tck = 1'b0;
  endtask

  task automatic clock_tms(input bit tms_v);
    bit unused;
    tck_cycle(tms_v, 1'b0, unused);
  endtask

  task automatic idle(input int unsigned n);
    repeat (n) clock_tms(1'b0);
  endtask

  task automatic tms_reset();
    repeat (5) clock_tms(1'b1);
  endtask

  // From Run-Test/Idle, back to Run-Test/Idle
  task automatic shift_ir(input bit [3:0] value, output bit [3:0] captured);
    clock_tms(1'b1);
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    for (int i = 0; i < 4; i++) tck_cycle(i == 3, value[i], captured[i]);
    clock_tms(1'b1);
    clock_tms(1'b0);
  endtask

  task automatic set_ir(input bit [3:0] value);
    bit [3:0] unused;
    shift_ir(value, unused);
  endtask

  // From Run-Test/Idle (or Select-DR-Scan), ends in Run-Test/Idle (or Select-DR-Scan)
  task automatic shift_dr(input int unsigned n, input bit [63:0] din, output bit [63:0] dout,
                          input bit from_select = 1'b0, input bit to_select = 1'b0);
    dout = '0;
    if (!from_select) clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    for (int i = 0; i < n; i++) tck_cycle(i == n - 1, din[i], dout[i]);
    clock_tms(1'b1);
    clock_tms(to_select);
  endtask

  // From Test-Logic-Reset by TMS 0, 1, 0, 0 into the IDCODE scan, ends in
  // Run-Test/Idle. The controller state after each of the four TMS edges is
  // returned in walk[0] to walk[3].
  task automatic idcode_from_reset(output bit [3:0][3:0] walk, output bit [31:0] idcode);
    bit [31:0] dout;
    clock_tms(1'b0);
    walk[0] = dut_state();
    clock_tms(1'b1);
    walk[1] = dut_state();
    clock_tms(1'b0);
    walk[2] = dut_state();
    clock_tms(1'b0);
    walk[3] = dut_state();
    for (int i = 0; i < 32; i++) tck_cycle(i == 31, 1'b0, dout[i]);
    clock_tms(1'b1);
    clock_tms(1'b0);
    idcode = dout;
  endtask

  // REGISTER ACCESS HOST
  bit [15:0] next_tag;
  bit issued[bit [15:0]];
  bit must_not_run[bit [15:0]];
  bit [31:0] mirror[1024];

  function automatic bit [43:0] make_cmd(bit write, bit [9:0] addr, bit [31:0] wdata);
    bit [43:0] c;
    c = '0;
    c[CMD_VALID] = 1'b1;
    c[CMD_WRITE] = write;
    c[41:32] = addr;
    c[31:0] = wdata;
    return c;
  endfunction

  // Every launched command carries a unique tag in wdata[31:16]
  task automatic launch(input bit write, input bit [9:0] addr, input bit [15:0] low,
                        output bit [15:0] tag, output bit [43:0] prior,
                        input bit from_select = 1'b0, input bit to_select = 1'b0);
    bit [63:0] dout;
    tag = next_tag++;
    issued[tag] = 1'b1;
    shift_dr(DR_W, 64'(make_cmd(write, addr, {tag, low})), dout, from_select, to_select);
    prior = dout[43:0];
  endtask

  task automatic poll(output bit [43:0] rsp, input bit from_select = 1'b0);
    bit [63:0] dout;
    shift_dr(DR_W, 64'h0, dout, from_select);
    rsp = dout[43:0];
  endtask

  task automatic poll_settled(output bit [43:0] rsp, input int unsigned max_polls,
                              output int unsigned polls);
    polls = 0;
    do begin
      idle(8);
      poll(rsp);
      polls++;
    end while (rsp[RSP_PENDING] && polls < max_polls);
  endtask

  function automatic int count_tag(bit [15:0] tag);
    int n = 0;
    foreach (perf_log[i]) if (perf_log[i].wdata[31:16] == tag) n++;
    return n;
  endfunction

  function automatic int find_tag(bit [15:0] tag);
    foreach (perf_log[i]) if (perf_log[i].wdata[31:16] == tag) return i;
    return -1;
  endfunction

  function automatic string rsp_str(bit [43:0] r);
    return $sformatf(
        "pend=%0b met=%0b core=%0b err=%0b done=%0b rdata=%08h",
        r[RSP_PENDING],
        r[RSP_MET_RESET],
        r[RSP_CORE_RESET],
        r[RSP_ERROR],
        r[RSP_DONE],
        r[31:0]
    );
  endfunction

  // Response of a command that the responder performed and that met no reset
  task automatic expect_performed(input bit [15:0] tag, input bit [43:0] r, input string what);
    int idx;
    idx = find_tag(tag);
    expect_that(count_tag(tag) == 1, $sformatf(
                "%s performed %0d times, response %s", what, count_tag(tag), rsp_str(r)));
    if (idx >= 0) begin
      expect_that(
          r[43:37] == 0 && !r[RSP_PENDING] && r[RSP_DONE] && !r[RSP_MET_RESET]
                  && !r[RSP_CORE_RESET] && r[RSP_ERROR] == perf_log[idx].err
                  && r[31:0] == perf_log[idx].rdata,
          $sformatf(
          "%s response %s, responder err=%0b rdata=%08h",
          what,
          rsp_str(
              r
          ),
          perf_log[idx].err,
          perf_log[idx].rdata
          ));
    end
  endtask

  task automatic access (input bit write, input bit [9:0] addr, input bit [15:0] low,
                         output bit [43:0] rsp, output bit [15:0] tag);
    bit [43:0] prior;
    int unsigned polls;
    launch(write, addr, low, tag, prior);
    poll_settled(rsp, 1, polls);
    expect_performed(tag, rsp, $sformatf("access tag %0d", tag));
    if (write && count_tag(tag) == 1 && !perf_log[find_tag(tag)].err) mirror[addr] = {tag, low};
  endtask

  task automatic checked_read(input bit [9:0] addr, input string what);
    bit [43:0] rsp;
    bit [15:0] tag;
    access (1'b0, addr, 16'h0, rsp, tag);
    expect_that(rsp[31:0] == mirror[addr], $sformatf(
                "%s read %03h = %08h, expected %08h", what, addr, rsp[31:0], mirror[addr]));
  endtask

  function automatic bit [9:0] rw_addr();
    return 10'(host_range(32'h010, 32'h2FF));
  endfunction

  // TESTS
  task automatic test_power_on();
    bit [43:0] rsp;
    int        count;
    test_begin("power_on_both_resets");
    count = perf_log.size();
    trst_n = 1'b0;
    rst_pin_n = 1'b0;
    por_pin_n = 1'b0;
    tck = 1'b0;
    repeat (6) clock_tms(1'b1);
    #(20 * CLK_HALF);
    watch_no_req = 1'b1;
    rst_pin_n = 1'b1;
    por_pin_n = 1'b1;
    #(3 * TCK_HALF);
    trst_n = 1'b1;
    idle(100);
    expect_that(perf_log.size() == count, "access performed after power-on reset");
    set_ir(INS_REGACC);
    poll(rsp);
    expect_that(rsp == 44'(1) << RSP_MET_RESET, $sformatf("first capture %s", rsp_str(rsp)));
    idle(20);
    watch_no_req = 1'b0;
    expect_that(req_violations == 0, "request seen after power-on reset");
    expect_that(perf_log.size() == count, "access performed by a status poll");
    test_end();
  endtask

  task automatic test_state_walk();
    int unsigned n_states;
    int unsigned n_arcs;
    bit [3:0] cap;
    int count;
    test_begin("tap_states_and_tms_arcs");
    count = perf_log.size();
    tms_reset();
    idle(1);
    // TDI stays 0 during the walk, so no IR value shifted in can become REGACC
    // and no register command is sent.
    for (int i = 0; i < 6000; i++) clock_tms(host_range(0, 99) < 45);
    tms_reset();
    idle(1);
    n_states = 0;
    n_arcs   = 0;
    foreach (visited[s]) begin
      n_states += int'(visited[s]);
      n_arcs += int'(arc_seen[s][0]) + int'(arc_seen[s][1]);
    end
    expect_that(n_states == 16, $sformatf("%0d of 16 states reached", n_states));
    expect_that(n_arcs == 32, $sformatf("%0d of 32 TMS arcs taken", n_arcs));
    expect_that(state_errors == 0, $sformatf(
                "%0d state mismatches in %0d TCK", state_errors, state_checks));
    expect_that(tdo_en_errors == 0, $sformatf("%0d TDO enable errors", tdo_en_errors));
    expect_that(perf_log.size() == count, "walk performed an access");
    shift_ir(INS_IDCODE, cap);
    test_end();
  endtask

  task automatic test_idcode_bypass();
    bit [63:0] dout;
    bit [63:0] din;
    bit [ 3:0] cap;
    bit [ 3:0] codes[5] = '{INS_BYPASS, 4'h0, 4'h3, 4'h7, 4'hE};

    test_begin("idcode_after_reset");
    tms_reset();
    idle(2);
    shift_dr(32, 64'h0, dout);
    expect_that(dout[31:0] == TB_IDCODE, $sformatf("IDCODE %08h", dout[31:0]));
    shift_ir(INS_IDCODE, cap);
    shift_dr(64, 64'h0, dout);
    expect_that(dout[31:0] == TB_IDCODE && dout[63:32] == 0, $sformatf(
                "IDCODE by instruction %016h", dout));
    test_end();

    test_begin("ir_capture_0101");
    for (int k = 0; k < 3; k++) begin
      shift_ir(INS_BYPASS, cap);
      expect_that(cap == 4'b0101, $sformatf("IR capture %04b", cap));
    end
    test_end();

    test_begin("bypass");
    foreach (codes[k]) begin
      set_ir(codes[k]);
      din = {xorshift(rng_host), xorshift(rng_host)};
      shift_dr(64, din, dout);
      expect_that(dout == {din[62:0], 1'b0}, $sformatf(
                  "IR %h bypass out %016h in %016h", codes[k], dout, din));
    end
    test_end();
  endtask

  task automatic test_regacc_basic();
    bit [43:0] rsp;
    bit [15:0] tag;
    bit [ 9:0] addrs [24];
    int        count;
    test_begin("regacc_read_write");
    set_ir(INS_REGACC);
    foreach (addrs[i]) begin
      addrs[i] = rw_addr();
      access (1'b1, addrs[i], 16'(xorshift(rng_host)), rsp, tag);
    end
    foreach (addrs[i]) checked_read(addrs[i], "read back");
    for (int i = 0; i < 8; i++) checked_read(rw_addr(), "random");
    test_end();

    test_begin("regacc_errors");
    count = perf_log.size();
    access (1'b1, 10'h004, 16'h1234, rsp, tag);
    expect_that(rsp[RSP_ERROR], "write to read-only address without error");
    checked_read(10'h004, "read-only unchanged");
    access (1'b0, 10'h3A5, 16'h0, rsp, tag);
    expect_that(rsp[RSP_ERROR], "unmapped read without error");
    access (1'b1, 10'h300, 16'h5555, rsp, tag);
    expect_that(rsp[RSP_ERROR], "unmapped write without error");
    expect_that(perf_log.size() == count + 4, "access count");
    test_end();
  endtask

  task automatic test_too_early();
    bit          [43:0] rsp;
    bit          [43:0] prior;
    bit          [15:0] tag;
    bit          [15:0] dropped;
    bit          [ 9:0] addr;
    int unsigned        polls;
    int                 count;
    test_begin("too_early_capture_pending");
    set_ir(INS_REGACC);
    addr  = rw_addr();
    count = perf_log.size();
    // Update-DR straight into Capture-DR, so the capture comes two TCK after the update
    launch(1'b0, addr, 16'h0, tag, prior, 1'b0, 1'b1);
    poll(rsp, 1'b1);
    expect_that(rsp == 44'(1) << RSP_PENDING, $sformatf("early capture %s", rsp_str(rsp)));
    poll_settled(rsp, 1, polls);
    expect_performed(tag, rsp, "early read");
    expect_that(rsp[31:0] == mirror[addr], "early read data");
    expect_that(perf_log.size() == count + 1, "access count");
    test_end();

    // A slow responder keeps the first command pending while the second arrives
    test_begin("command_while_pending_dropped");
    count = perf_log.size();
    delay_min = 1000;
    delay_max = 1000;
    launch(1'b0, addr, 16'h0, tag, prior, 1'b0, 1'b1);
    launch(1'b1, addr, 16'hDEAD, dropped, rsp, 1'b1, 1'b0);
    must_not_run[dropped] = 1'b1;
    expect_that(rsp == 44'(1) << RSP_PENDING, $sformatf("early capture %s", rsp_str(rsp)));
    poll(rsp);
    expect_that(rsp == 44'(1) << RSP_PENDING, $sformatf("second capture %s", rsp_str(rsp)));
    delay_min = 0;
    delay_max = 8;
    poll_settled(rsp, 4, polls);
    expect_performed(tag, rsp, "slow read");
    expect_that(rsp[31:0] == mirror[addr], "slow read data");
    expect_that(count_tag(dropped) == 0, "command sent while pending was performed");
    expect_that(perf_log.size() == count + 1, "access count");
    checked_read(addr, "after dropped write");
    test_end();
  endtask

  task automatic odd_writes(input int unsigned n, output bit [9:0] last_addr);
    bit [43:0] rsp;
    bit [15:0] tag;
    for (int i = 0; i < n; i++) begin
      last_addr = rw_addr();
      access (1'b1, last_addr, 16'(xorshift(rng_host)), rsp, tag);
    end
  endtask

  task automatic expect_after_tap_reset();
    bit [43:0] rsp;
    set_ir(INS_REGACC);
    poll(rsp);
    expect_that(rsp == 44'(1) << RSP_MET_RESET, $sformatf(
                "first capture after TAP reset %s", rsp_str(rsp)));
  endtask

  // Ends a watch that began before the reset: 100 more TCK without a request, and
  // no access repeated
  task automatic expect_quiet(input int count, input string after);
    idle(100);
    watch_no_req = 1'b0;
    expect_that(req_violations == 0, {"request raised after ", after});
    expect_that(perf_log.size() == count, {"request repeated after ", after});
  endtask

  // Read back of the last write, the only access since the count was taken
  task automatic read_after(input bit [9:0] addr, input int count, input string what);
    checked_read(addr, what);
    expect_that(perf_log.size() == count + 1, "access count");
  endtask

  // Reset pin low at ps after the call for len ps, to be forked
  task automatic pulse_low(ref logic pin, input int unsigned at, input int unsigned len);
    #(at);
    pin = 1'b0;
    #(len);
    pin = 1'b1;
  endtask

  task automatic test_dr7_tap_reset(input bit use_trst);
    bit [9:0] addr;
    int       count;
    test_begin(use_trst ? "dr7_odd_accesses_then_trst" : "dr7_odd_accesses_then_tms_reset");
    set_ir(INS_REGACC);
    odd_writes(3, addr);
    count = perf_log.size();
    watch_no_req = 1'b1;
    if (use_trst) begin
      trst_n = 1'b0;
      repeat (3) clock_tms(1'b0);
      trst_n = 1'b1;
    end else begin
      tms_reset();
      clock_tms(1'b1);
    end
    expect_quiet(count, "TAP reset");
    expect_after_tap_reset();
    idle(50);
    expect_that(perf_log.size() == count, "request repeated after poll");
    read_after(addr, count, "after TAP reset");
    test_end();
  endtask

  task automatic test_dr7_core_reset();
    bit [43:0] rsp;
    bit [43:0] last;
    bit [15:0] tag;
    bit [ 9:0] addr;
    int        count;
    test_begin("dr7_odd_accesses_then_core_reset");
    set_ir(INS_REGACC);
    odd_writes(2, addr);
    access (1'b0, addr, 16'h0, last, tag);
    count = perf_log.size();
    #(7 * CLK_HALF);
    rst_pin_n = 1'b0;
    #(60 * CLK_HALF);
    rst_pin_n = 1'b1;
    #(4 * CLK_HALF);
    watch_no_req = 1'b1;
    expect_quiet(count, "core reset");
    poll(rsp);
    expect_that(rsp == last, $sformatf(
                "status after core reset %s, before it %s", rsp_str(rsp), rsp_str(last)));
    read_after(addr, count, "after core reset");
    test_end();
  endtask

  task automatic test_both_resets();
    bit [9:0] addr;
    int       count;
    test_begin("both_resets_together");
    set_ir(INS_REGACC);
    odd_writes(3, addr);
    count = perf_log.size();
    watch_no_req = 1'b1;
    rst_pin_n = 1'b0;
    trst_n = 1'b0;
    repeat (3) clock_tms(1'b1);
    trst_n = 1'b1;
    #(5 * CLK_HALF);
    rst_pin_n = 1'b1;
    expect_quiet(count, "both resets");
    expect_after_tap_reset();
    read_after(addr, count, "after both resets");
    test_end();
  endtask

  task automatic test_async_trst();
    bit [ 3:0][3:0] walk;
    bit [31:0]      idcode;
    bit             b;
    test_begin("async_trst_in_shift_dr");
    set_ir(INS_REGACC);
    clock_tms(1'b1);
    clock_tms(1'b0);
    clock_tms(1'b0);
    for (int i = 0; i < 7; i++) tck_cycle(1'b0, 1'b1, b);
    expect_that(dut_state() == S_SHIFT_DR, "not in Shift-DR before TRST");
    // TCK stays low throughout the pulse
    #(TCK_HALF);
    trst_n = 1'b0;
    #(TCK_HALF / 4);
    expect_that(dut_state() == S_RESET, "TRST did not reset the controller without TCK");
    expect_that(tdo_en == 1'b0, "TDO still enabled during TRST");
    expect_that(dut.ir == INS_IDCODE, "IR not IDCODE during TRST");
    #(TCK_HALF / 4);
    trst_n = 1'b1;
    #(TCK_HALF);
    idcode_from_reset(walk, idcode);
    expect_that(walk[0] == S_IDLE, "TMS 0 did not reach Run-Test/Idle");
    expect_that(walk[1] == S_SELECT_DR, "TMS 1 did not reach Select-DR-Scan");
    expect_that(walk[2] == S_CAPTURE_DR, "TMS 0 did not reach Capture-DR");
    expect_that(walk[3] == S_SHIFT_DR, "TMS 0 did not reach Shift-DR");
    expect_that(idcode == TB_IDCODE, $sformatf("after TRST Shift-DR gave %08h", idcode));
    expect_after_tap_reset();
    test_end();
  endtask

  task automatic test_first_cycle_after_tap_reset();
    test_begin("access_first_tck_after_tap_reset");
    trst_n = 1'b0;
    repeat (2) clock_tms(1'b0);
    trst_n = 1'b1;
    clock_tms(1'b0);
    set_ir(INS_REGACC);
    checked_read(rw_addr(), "first after TRST");
    tms_reset();
    clock_tms(1'b0);
    set_ir(INS_REGACC);
    checked_read(rw_addr(), "first after TMS reset");
    test_end();
  endtask

  // Core reset released at swept times around the Update-DR that launches
  task automatic test_core_release_sweep();
    bit          [43:0] rsp;
    bit          [43:0] prior;
    bit          [15:0] tag;
    bit          [ 9:0] addr;
    int unsigned        polls;
    int unsigned        n_reset_answer;
    int unsigned        n_performed;
    int                 count;
    int unsigned        rel;
    test_begin("access_around_core_reset_release");
    set_ir(INS_REGACC);
    n_reset_answer = 0;
    n_performed = 0;
    for (int k = 0; k < 64; k++) begin
      rst_pin_n = 1'b0;
      idle(4);
      count = perf_log.size();
      // The command is accepted at the 49th rising TCK edge of the scan
      rel   = 97 * TCK_HALF - 5 * TCK_PERIOD + k * 2347;
      fork
        begin
          #(rel);
          rst_pin_n = 1'b1;
        end
      join_none
      addr = rw_addr();
      launch(k[0], addr, 16'(k), tag, prior);
      poll_settled(rsp, 3, polls);
      if (rsp[RSP_CORE_RESET]) begin
        n_reset_answer++;
        must_not_run[tag] = 1'b1;
        expect_that(
            rsp[RSP_DONE] && rsp[RSP_ERROR] && !rsp[RSP_MET_RESET]
                    && rsp[31:0] == 0 && perf_log.size() == count,
            $sformatf(
            "k=%0d core reset answer %s, %0d performed", k, rsp_str(rsp), perf_log.size() - count));
      end else begin
        n_performed++;
        expect_performed(tag, rsp, $sformatf("k=%0d", k));
        expect_that(perf_log.size() == count + 1, $sformatf("k=%0d count", k));
        if (k[0]) mirror[addr] = {tag, 16'(k)};
      end
      wait (rst_pin_n);
    end
    $display("  release sweep: %0d core-reset answers, %0d performed", n_reset_answer, n_performed);
    expect_that(n_reset_answer > 0 && n_performed > 0, "sweep did not cross the boundary");
    test_end();
  endtask

  // Core reset pulses at swept times while a request is in flight
  task automatic test_core_reset_in_flight();
    bit          [43:0] rsp;
    bit          [43:0] prior;
    bit          [15:0] tag;
    bit          [ 9:0] addr;
    int unsigned        polls;
    int unsigned        n_normal;
    int unsigned        n_met;
    int unsigned        n_cancel;
    int unsigned        len;
    int                 count;
    int unsigned        at;
    bit          [43:0] stored;
    test_begin("core_reset_with_request_in_flight");
    set_ir(INS_REGACC);
    n_normal = 0;
    n_met = 0;
    n_cancel = 0;
    for (int k = 0; k < 96; k++) begin
      count = perf_log.size();
      addr = rw_addr();
      // Offsets avoid landing exactly on a TCK edge
      at = 97 * TCK_HALF + 300 + (k / 2) * 2447;
      len = k[0] ? host_range(60 * CLK_HALF, 800 * CLK_HALF) :
          host_range(3 * CLK_HALF, 30 * CLK_HALF);
      fork
        pulse_low(rst_pin_n, at, len);
      join_none
      launch(k[1], addr, 16'(k), tag, prior);
      poll_settled(rsp, 10, polls);
      expect_that(!rsp[RSP_PENDING] && rsp[RSP_DONE], $sformatf(
                  "k=%0d not settled %s", k, rsp_str(rsp)));
      expect_that(count_tag(tag) <= 1, $sformatf("k=%0d performed %0d times", k, count_tag(tag)));
      expect_that(perf_log.size() <= count + 1, $sformatf("k=%0d invented access", k));

      // A capture during the reset also shows core_reset for the core in reset
      // now. The poll after the reset shows the stored response alone.
      wait (rst_pin_n);
      idle(4);
      poll(stored);
      expect_that(
          stored == rsp || (rsp[RSP_CORE_RESET] && stored == (rsp & ~CORE_RESET_BIT)), $sformatf(
          "k=%0d response %s after the reset, %s during it", k, rsp_str(stored), rsp_str(rsp)));
      rsp = stored;

      if (rsp[RSP_MET_RESET]) begin
        if (rsp[RSP_CORE_RESET]) n_cancel++;
        else n_met++;
        expect_that(rsp[RSP_ERROR] && rsp[31:0] == 0, $sformatf(
                    "k=%0d met reset %s", k, rsp_str(rsp)));
        // A reset this long is seen on the TCK side before the core can answer
        if (len >= 60 * CLK_HALF) begin
          expect_that(rsp[RSP_CORE_RESET], $sformatf(
                      "k=%0d long reset without core_reset %s", k, rsp_str(rsp)));
        end
      end else if (rsp[RSP_CORE_RESET]) begin
        n_cancel++;
        expect_that(count_tag(tag) == 0, $sformatf("k=%0d core reset answer but performed", k));
      end else begin
        n_normal++;
        expect_performed(tag, rsp, $sformatf("k=%0d", k));
      end
      if (k[1] && count_tag(tag) == 1) mirror[addr] = {tag, 16'(k)};
      checked_read(addr, $sformatf("k=%0d follow-up", k));
    end
    $display("  in-flight sweep: %0d normal, %0d met_reset, %0d core_reset", n_normal, n_met,
             n_cancel);
    expect_that(n_met > 0 && n_normal > 0 && n_cancel > 0, "sweep missed an outcome");
    test_end();
  endtask

  // TAP reset pulses while a request is in flight, with normal and slow responders
  task automatic test_tap_reset_in_flight(input bit slow);
    bit [43:0] rsp;
    bit [43:0] prior;
    bit [15:0] tag;
    bit [15:0] tag2;
    bit [9:0] addr;
    bit [9:0] addr2;
    int unsigned polls;
    int unsigned len;
    int unsigned at;
    int unsigned old_min;
    int unsigned old_max;
    test_begin(slow ? "tap_reset_in_flight_slow_core" : "tap_reset_in_flight");
    cover_new_req_on_dropped = 0;
    old_min = delay_min;
    old_max = delay_max;
    for (int k = 0; k < (slow ? 16 : 48); k++) begin
      if (slow) begin
        delay_min = 900;
        delay_max = 1600;
      end
      set_ir(INS_REGACC);
      addr = rw_addr();
      do addr2 = rw_addr(); while (addr2 == addr);
      at  = 97 * TCK_HALF + 500 + k * (slow ? 7919 : 2531);
      len = host_range(TCK_HALF, 3 * TCK_PERIOD);
      if ((at + len) % TCK_HALF < 5) len += 50;
      fork
        pulse_low(trst_n, at, len);
      join_none
      launch(k[0], addr, 16'(k), tag, prior);
      idle(12);
      wait (trst_n);
      idle(1);
      expect_after_tap_reset();
      expect_that(count_tag(tag) <= 1, $sformatf("k=%0d performed %0d times", k, count_tag(tag)));
      launch(1'b0, addr2, 16'h0, tag2, prior);
      poll_settled(rsp, 30, polls);
      expect_performed(tag2, rsp, $sformatf("k=%0d next access", k));
      expect_that(count_tag(tag) <= 1, $sformatf("k=%0d old performed %0d times", k, count_tag(tag)
                  ));
      if (k[0] && count_tag(tag) == 1) mirror[addr] = {tag, 16'(k)};
      delay_min = old_min;
      delay_max = old_max;
      checked_read(addr2, $sformatf("k=%0d next data", k));
    end
    if (slow) begin
      $display("  %0d core cycles with a new request behind a dropped access",
               cover_new_req_on_dropped);
      expect_that(cover_new_req_on_dropped > 0, "no new request met a dropped access");
    end
    test_end();
  endtask

  // The first response lands around the Update-DR of a second command
  task automatic test_command_near_response();
    bit [43:0] rsp;
    bit [43:0] prior;
    bit [15:0] tag1;
    bit [15:0] tag2;
    bit [9:0] addr1;
    bit [9:0] addr2;
    int unsigned polls;
    int unsigned n_taken;
    int unsigned n_dropped;
    test_begin("second_command_near_first_response");
    set_ir(INS_REGACC);
    n_taken = 0;
    n_dropped = 0;
    cover_wait_ack_low = 0;
    for (int k = 0; k < 80; k++) begin
      addr1 = rw_addr();
      do addr2 = rw_addr(); while (addr2 == addr1 || mirror[addr2] == mirror[addr1]);
      delay_min = 370 + k;
      delay_max = delay_min;
      launch(1'b0, addr1, 16'h0, tag1, prior);
      // Every other time the core clock stops while ack is high, so the second
      // command meets an ack that stays high for several TCK
      fork
        begin
          wait (req === 1'b1);
          #1;
          delay_min = 0;
          delay_max = 8;
          if (k[0]) begin
            wait (dut.u_bridge_core.ack_r === 1'b1);
            clk_hold = 1'b1;
            #(host_range(TCK_PERIOD, 6 * TCK_PERIOD));
            clk_hold = 1'b0;
          end
        end
      join_none
      launch(1'b0, addr2, 16'h0, tag2, prior);
      poll_settled(rsp, 4, polls);
      expect_that(count_tag(tag1) == 1, $sformatf(
                  "k=%0d first performed %0d times", k, count_tag(tag1)));
      if (count_tag(tag2) != 0) begin
        n_taken++;
        expect_performed(tag2, rsp, $sformatf("k=%0d second", k));
      end else begin
        n_dropped++;
        must_not_run[tag2] = 1'b1;
        expect_performed(tag1, rsp, $sformatf("k=%0d first", k));
      end
    end
    $display("  %0d second commands taken, %0d dropped, %0d TCK waiting for ack low", n_taken,
             n_dropped, cover_wait_ack_low);
    expect_that(n_taken > 0 && n_dropped > 0, "sweep did not cross the boundary");
    expect_that(cover_wait_ack_low > 0, "no command waited for ack low");
    test_end();
  endtask

  // Status polls while a core reset pin is low, and a command refused then
  task automatic test_poll_in_core_reset();
    bit          [43:0] rsp;
    bit          [43:0] last;
    bit          [43:0] prior;
    bit          [43:0] refused;
    bit          [15:0] tag;
    bit          [ 9:0] addr;
    int                 count;
    int unsigned        violations;
    test_begin("status_poll_in_core_reset");
    set_ir(INS_REGACC);
    addr = rw_addr();
    access (1'b0, addr, 16'h0, last, tag);
    count = perf_log.size();
    violations = req_violations;
    watch_no_req = 1'b1;

    // i_rst_n alone, i_por_n alone, then the two pins swapping in one step
    for (int pin = 0; pin < 3; pin++) begin
      if (pin == 1) por_pin_n = 1'b0;
      else rst_pin_n = 1'b0;
      idle(3);
      poll(rsp);
      expect_that(rsp == (last | CORE_RESET_BIT), $sformatf(
                  "pin %0d low: poll %s, before the reset %s", pin, rsp_str(rsp), rsp_str(last)));
      if (pin == 2) begin
        rst_pin_n = 1'b1;
        por_pin_n = 1'b0;
        poll(rsp);
        expect_that(rsp == (last | CORE_RESET_BIT), $sformatf("pins swapped: poll %s", rsp_str(rsp)
                    ));
      end
      rst_pin_n = 1'b1;
      por_pin_n = 1'b1;
      idle(3);
      poll(rsp);
      expect_that(rsp == last, $sformatf(
                  "pin %0d released: poll %s, before the reset %s", pin, rsp_str(rsp), rsp_str(last)
                  ));
    end

    // A command at Update-DR in reset is refused, and the refusal outlasts it
    refused = '0;
    refused[RSP_DONE] = 1'b1;
    refused[RSP_ERROR] = 1'b1;
    refused[RSP_CORE_RESET] = 1'b1;
    por_pin_n = 1'b0;
    idle(3);
    launch(1'b1, addr, 16'h55AA, tag, prior);
    must_not_run[tag] = 1'b1;
    idle(8);
    poll(rsp);
    expect_that(rsp == refused, $sformatf("command in reset: poll %s", rsp_str(rsp)));
    por_pin_n = 1'b1;
    idle(3);
    poll(rsp);
    expect_that(rsp == refused, $sformatf("refusal after the reset: poll %s", rsp_str(rsp)));

    watch_no_req = 1'b0;
    expect_that(req_violations == violations, "request raised during the core reset");
    expect_that(perf_log.size() == count, "access performed during the core reset");
    read_after(addr, count, "after the core reset");
    test_end();
  endtask

  // TCK never runs until both core resets are over, with TRST low from power-up
  task automatic test_power_on_tck_still();
    bit [ 3:0][3:0] walk;
    bit [31:0]      idcode;
    test_begin("power_on_with_tck_still");
    rst_pin_n = 1'b0;
    por_pin_n = 1'b0;
    // The simulation acts on reset edges, where the hardware acts on the level
    // from any power-up state. The pin and the bridge reset therefore start
    // high for 1 ps, so that both fall.
    force dut.trst_sync_n = 1'b1;
    trst_n = 1'b1;
    #1;
    trst_n = 1'b0;
    #1;
    release dut.trst_sync_n;
    #(40 * CLK_HALF);
    watch_no_req = 1'b1;
    expect_that(
        dut.tck_req == 1'b0 && dut.u_bridge_tck.pending_r == 1'b0, $sformatf(
        "request %0b pending %0b with TRST low and no TCK", dut.tck_req, dut.u_bridge_tck.pending_r
        ));
    expect_that(dut.trst_sync_n == 1'b0, "bridge out of TRST without TCK");
    rst_pin_n = 1'b1;
    por_pin_n = 1'b1;
    #(200 * CLK_HALF);
    expect_that(
        !dut.u_bridge_core.req_seen && 2'(dut.u_bridge_core.state_r) == 2'd0 &&
                    !dut.u_bridge_core.ack_r,
        "core side not idle after its reset with TCK still");
    trst_n = 1'b1;
    #(3 * TCK_HALF);
    idcode_from_reset(walk, idcode);
    expect_that(walk[3] == S_SHIFT_DR, "TMS 0, 1, 0, 0 after power-up did not reach Shift-DR");
    expect_that(idcode == TB_IDCODE, $sformatf("first Shift-DR gave %08h", idcode));
    expect_that(perf_log.size() == 0, "access performed before the first command");
    watch_no_req = 1'b0;
    expect_that(req_violations == 0, "request seen before the first command");
    expect_after_tap_reset();
    checked_read(rw_addr(), "first TAP access after power-up");
    test_end();
  endtask

  // TMS from Run-Test/Idle to each state, in the order of the state encoding
  string path_to[16] = '{
      "10101",
      "101",
      "100",
      "1010",
      "11",
      "1011",
      "10",
      "1",
      "110101",
      "1101",
      "1100",
      "11010",
      "",
      "11011",
      "110",
      "111"
  };

  // TRST pulse with TCK stopped in each state, a request held high in the
  // first round, then TMS 0, 1, 0, 0 and IDCODE
  task automatic test_trst_tck_stopped_every_state();
    bit [ 3:0][3:0] walk;
    bit [31:0]      idcode;
    bit [43:0]      prior;
    bit [15:0]      tag;
    int             count;
    test_begin("trst_with_tck_stopped_in_every_state");
    for (int state = 0; state < 16; state++) begin
      tms_reset();
      idle(1);
      count = perf_log.size();
      if (state == 0) begin
        // A slow responder keeps the request high while TCK stops
        delay_min = 2000;
        delay_max = 2000;
        set_ir(INS_REGACC);
        launch(1'b1, rw_addr(), 16'h7E57, tag, prior);
        idle(4);
        expect_that(dut.tck_req == 1'b1, "request not high before TRST");
      end
      for (int i = 0; i < path_to[state].len(); i++) clock_tms(path_to[state][i] == "1");
      expect_that(dut_state() == 4'(state), $sformatf("walk did not reach %s", state_name[state]));

      #(TCK_HALF / 3);
      trst_n = 1'b0;
      #(TCK_HALF / 5);
      expect_that(dut_state() == S_RESET && dut.ir == INS_IDCODE && tdo_en == 1'b0, $sformatf(
                  "TRST in %s without TCK left the controller in %s",
                  state_name[state],
                  state_name[dut_state()]
                  ));
      expect_that(
          dut.tck_req == 1'b0 && dut.u_bridge_tck.pending_r == 1'b0 &&
                      dut.u_bridge_tck.rsp_r == 44'(1) << RSP_MET_RESET,
          $sformatf(
          "TRST in %s without TCK left request %0b pending %0b",
          state_name[state],
          dut.tck_req,
          dut.u_bridge_tck.pending_r
          ));
      #(TCK_HALF / 5);
      trst_n = 1'b1;
      #(TCK_HALF);

      idcode_from_reset(walk, idcode);
      expect_that(
          walk[3] == S_SHIFT_DR, $sformatf(
          "TMS 0, 1, 0, 0 after TRST in %s reached %s", state_name[state], state_name[walk[3]]));
      expect_that(idcode == TB_IDCODE, $sformatf(
                  "after TRST in %s Shift-DR gave %08h", state_name[state], idcode));
      if (state == 0) begin
        delay_min = 0;
        delay_max = 8;
        #(4400 * CLK_HALF);
        expect_that(count_tag(tag) <= 1, $sformatf(
                    "held request performed %0d times", count_tag(tag)));
        if (count_tag(tag) == 1) mirror[perf_log[find_tag(tag)].addr] = {tag, 16'h7E57};
      end
      expect_that(perf_log.size() == count + ((state == 0) ? count_tag(tag) : 0), $sformatf(
                  "TRST in %s performed an access that was not sent", state_name[state]));
      expect_after_tap_reset();
      checked_read(rw_addr(), $sformatf("after TRST in %s", state_name[state]));
    end
    test_end();
  endtask

  // TRST falling at swept offsets from two TCK before the Update-DR of a write
  // until its handshake is over, with short and long pulses. Every access the
  // core side performs is compared with the command sent.
  localparam int unsigned SWEEP_STEP = 397;  // ps, prime to both clock periods
  localparam int unsigned SWEEP_FIRST = 91 * TCK_HALF;  // the 46th rising edge of the launch
  localparam int unsigned SWEEP_SPAN = 24 * TCK_HALF;

  task automatic test_trst_swept_over_write();
    bit          [43:0] prior;
    bit          [15:0] tag;
    bit          [ 9:0] addr;
    int                 count;
    int                 index;
    int unsigned        at;
    int unsigned        len;
    int unsigned        n_performed;
    int unsigned        n_not_performed;
    int unsigned        n_taken;
    int unsigned        accepted_before;
    test_begin("trst_swept_over_a_write");
    cover_start_after_drop = 0;
    n_performed = 0;
    n_not_performed = 0;
    n_taken = 0;
    for (int k = 0; k * SWEEP_STEP < SWEEP_SPAN; k++) begin
      tms_reset();
      idle(1);
      set_ir(INS_REGACC);
      addr = rw_addr();
      delay_min = k % 9;
      delay_max = delay_min;
      count = perf_log.size();
      accepted_before = accepts;
      at = SWEEP_FIRST + k * SWEEP_STEP;
      len = (k % 3 == 0) ? 1200 + (k * 7919) % TCK_HALF : 1200 + (k * 7919) % (3 * TCK_PERIOD);
      // Release away from a TCK edge, where TMS = 0 would be taken either way
      if ((at + len) % TCK_HALF < 20) len += 40;
      if ((at + len) % TCK_HALF > TCK_HALF - 20) len += 40;
      fork
        pulse_low(trst_n, at, len);
      join_none
      launch(1'b1, addr, 16'(k), tag, prior);
      idle(12);
      wait (trst_n);
      tms_reset();
      idle(1);
      #(200 * CLK_HALF);

      if (accepts != accepted_before) n_taken++;
      expect_that(count_tag(tag) <= 1, $sformatf(
                  "k=%0d write performed %0d times", k, count_tag(tag)));
      expect_that(perf_log.size() == count + count_tag(tag), $sformatf(
                  "k=%0d core performed %0d accesses", k, perf_log.size() - count));
      index = find_tag(tag);
      if (index >= 0) begin
        n_performed++;
        expect_that(
            perf_log[index].write && perf_log[index].addr == addr
                && perf_log[index].wdata == {tag, 16'(k)},
            $sformatf(
            "k=%0d core performed %s %03h = %08h, sent write %03h = %08h",
            k,
            perf_log[index].write ? "write" : "read",
            perf_log[index].addr,
            perf_log[index].wdata,
            addr,
            {
              tag, 16'(k)
            }
            ));
        mirror[addr] = {tag, 16'(k)};
      end else begin
        n_not_performed++;
      end
      expect_after_tap_reset();
      checked_read(addr, $sformatf("k=%0d read back", k));
    end
    delay_min = 0;
    delay_max = 8;
    $display("  TRST sweep: %0d commands taken, %0d performed, %0d not performed,", n_taken,
             n_performed, n_not_performed);
    $display("  %0d core cycles latching a command after TRST took its request down",
             cover_start_after_drop);
    expect_that(n_performed > 0 && n_not_performed > 0 && n_taken > n_performed,
                "sweep did not cross every outcome");
    expect_that(cover_start_after_drop > 0, "no core latch after TRST took the request down");
    test_end();
  endtask

  // A single Test-Logic-Reset edge, then the shortest path to Capture-DR, which
  // comes one edge after the synchronized TCK reset ends
  task automatic test_idcode_after_short_tlr();
    bit [63:0] dout;
    test_begin("idcode_after_one_tlr_edge");
    set_ir(INS_BYPASS);
    repeat (3) clock_tms(1'b1);
    clock_tms(1'b0);
    shift_dr(32, 64'h0, dout);
    expect_that(dout[31:0] == TB_IDCODE, $sformatf("IDCODE %08h", dout[31:0]));
    test_end();
  endtask

  task automatic test_no_invented();
    bit [15:0] t;
    int        last;
    bit        seen [bit [15:0]];
    test_begin("no_access_invented_or_repeated");
    last = -1;
    foreach (perf_log[i]) begin
      t = perf_log[i].wdata[31:16];
      expect_that(issued.exists(t), $sformatf("access %0d with tag %0d never issued", i, t));
      expect_that(!seen.exists(t), $sformatf("tag %0d performed twice", t));
      expect_that(!must_not_run.exists(t), $sformatf("tag %0d performed though answered", t));
      expect_that(int'(t) > last, $sformatf("tag %0d out of order", t));
      seen[t] = 1'b1;
      last = int'(t);
    end
    expect_that(state_errors == 0, $sformatf("%0d state mismatches over the run", state_errors));
    expect_that(tdo_en_errors == 0, $sformatf("%0d TDO enable errors over the run", tdo_en_errors));
    $display("  %0d commands issued, %0d performed, %0d TCK checked", issued.size(),
             perf_log.size(), state_checks);
    test_end();
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phase_ps=%d", phase_ps)) phase_ps = 0;
    if ($test$plusargs("random_phase")) phase_ps = (seed * 32'd2654435761) % (2 * CLK_HALF);
    rng_host = 32'h1234_5678 ^ seed;
    rng_resp = 32'h9E37_79B9 ^ (seed << 1);
    if (rng_host == 0) rng_host = 1;
    $display("seed %0d, core clock phase %0d ps", seed, phase_ps);
    delay_min = 0;
    delay_max = 8;
    tms = 1'b1;
    tdi = 1'b0;
    tck = 1'b0;
    trst_n = 1'b0;
    rst_pin_n = 1'b0;
    por_pin_n = 1'b1;
    exp_state = S_RESET;
    foreach (regs[i]) begin
      regs[i]   = xorshift(rng_host);
      mirror[i] = regs[i];
    end
    foreach (regs[i]) if (i >= int'(UNMAPPED_FIRST)) mirror[i] = 32'h0;

    test_power_on_tck_still();
    test_power_on();
    test_state_walk();
    test_idcode_bypass();
    test_regacc_basic();
    test_too_early();
    test_command_near_response();
    test_dr7_tap_reset(1'b0);
    test_dr7_tap_reset(1'b1);
    test_dr7_core_reset();
    test_both_resets();
    test_async_trst();
    test_first_cycle_after_tap_reset();
    test_core_release_sweep();
    test_core_reset_in_flight();
    test_tap_reset_in_flight(1'b0);
    test_tap_reset_in_flight(1'b1);
    test_poll_in_core_reset();
    test_trst_tck_stopped_every_state();
    test_trst_swept_over_write();
    test_idcode_after_short_tlr();
    test_no_invented();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
