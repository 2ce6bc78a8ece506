// Gate-level testbench of the pnr netlist: start from X, watch the control outputs, run March C-.
`timescale 1ps / 1ps
module cmb_gate_tb;

  // Port widths of the pnr build, given here because Icarus cannot read the packages
  localparam int unsigned N = 8;
  localparam int unsigned FUSE_ADDR_W = 8;
  localparam int unsigned FUSE_WORD_W = 39;
  localparam int unsigned FUSE_BIT_W = 6;
  localparam int unsigned ADDR_W = 16;
  localparam int unsigned DATA_W = 144;

  localparam int unsigned CLK_PERIOD = 2222;
  localparam int unsigned TCK_PERIOD = 20000;
  localparam int unsigned TCK_PHASE = 3000;

  // Register word addresses
  localparam logic [9:0] REG_ID = 10'h000;
  localparam logic [9:0] REG_CTRL = 10'h002;
  localparam logic [9:0] REG_MODE = 10'h003;
  localparam logic [9:0] REG_STATUS = 10'h004;
  localparam logic [9:0] REG_INST_SEL = 10'h005;
  localparam logic [9:0] REG_RUN_CYCLES = 10'h008;
  localparam logic [9:0] REG_INST_FAIL = 10'h009;
  localparam logic [9:0] REG_IRQ_EN = 10'h00D;
  localparam logic [9:0] REG_FAIL_COUNT = 10'h020;

  // TAP instruction and REGACC response fields
  localparam int unsigned IR_W = 4;
  localparam logic [3:0] IR_REGACC = 4'h8;
  localparam int unsigned REGACC_W = 44;
  localparam int unsigned TAP_MIN_IDLE = 8;
  localparam int unsigned RESP_DONE = 32;
  localparam int unsigned RESP_ERROR = 33;
  localparam int unsigned RESP_CORE_RESET = 34;
  localparam int unsigned RESP_MET_RESET = 35;
  localparam int unsigned RESP_PENDING = 36;

  localparam logic [31:0] ID_VALUE = 32'h434D_4210;
  localparam logic [31:0] IDCODE = 32'h0C3B_5001;
  localparam logic [31:0] MARCH_CM = 32'h1;
  localparam int unsigned STATUS_DONE = 2;
  localparam int unsigned STATUS_FAIL = 3;
  localparam int unsigned STATUS_ERROR = 4;
  localparam int unsigned STATUS_FUSE_BUSY = 18;

  // Instance depths of the pnr build
  function automatic int unsigned depth_of(input int index);
    case (index)
      3, 4: return 64;
      5, 6: return 128;
      7: return 2048;
      default: return 256;
    endcase
  endfunction

  // Core reset length and, with TCK still, the core cycles before TCK starts
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned STILL_CYCLES = 200;

  // The power-on load takes at most four attempts of 2,820 cycles
  localparam int unsigned LOAD_LIMIT = 4 * 2820;

  // PINS
  logic                   i_clk;
  logic                   i_rst_n;
  logic                   i_por_n;
  logic                   i_tck;
  logic                   i_tms;
  logic                   i_tdi;
  logic                   i_trst_n;
  logic                   o_tdo;
  logic                   o_tdo_en;
  logic                   i_psel;
  logic                   i_penable;
  logic                   i_pwrite;
  logic [           11:0] i_paddr;
  logic [           31:0] i_pwdata;
  logic [            3:0] i_pstrb;
  logic [            2:0] i_pprot;
  logic [           31:0] o_prdata;
  logic                   o_pready;
  logic                   o_pslverr;
  logic                   o_irq;
  logic                   o_busy;
  logic                   o_done;
  logic                   o_fail;
  logic                   o_repair_valid;
  logic [FUSE_ADDR_W-1:0] o_fuse_addr;
  logic                   o_fuse_sense;
  logic [FUSE_WORD_W-1:0] i_fuse_rdata;
  logic                   o_fuse_pgm;
  logic [ FUSE_BIT_W-1:0] o_fuse_bit;
  logic [          N-1:0] i_fn_ce;
  logic [          N-1:0] i_fn_we;
  logic [   N*ADDR_W-1:0] i_fn_addr;
  logic [   N*DATA_W-1:0] i_fn_wdata;
  logic [   N*DATA_W-1:0] o_fn_rdata;
  logic [          N-1:0] o_test_mode;

  cmb_pnr_top u_pnr (
      `include "cmb_pnr_top_ports.svh"
  );

  // MACRO PINS
  // Chip enable and write enable as each fakeram macro sees them. The names are
  // the flattened instance names of the netlist.
  logic [N-1:0] macro_ce;
  logic [N-1:0] macro_we;

  `define CMB_GATE_MACRO_PIN(pin) { \
    u_pnr.\g_mem[7].g_2048x39.u_ram .pin, \
    u_pnr.\g_mem[6].g_128x64.u_ram .pin, \
    u_pnr.\g_mem[5].g_128x64.u_ram .pin, \
    u_pnr.\g_mem[4].g_64x21.u_ram .pin, \
    u_pnr.\g_mem[3].g_64x21.u_ram .pin, \
    u_pnr.\g_mem[2].g_256x32.u_ram .pin, \
    u_pnr.\g_mem[1].g_256x32.u_ram .pin, \
    u_pnr.\g_mem[0].g_256x32.u_ram .pin \
  }

  assign macro_ce = `CMB_GATE_MACRO_PIN(ce_in);
  assign macro_we = `CMB_GATE_MACRO_PIN(we_in);

  `undef CMB_GATE_MACRO_PIN

  // CONTROL OUTPUTS
  // Bit k of watched is named names[k]. A core output must be known after the
  // first i_clk rising edge with the core resets low, and o_tdo_en at once,
  // because TRST clears the TDO stage without a clock.
  localparam int unsigned WATCHED = 10 + 3 * N;

  logic  [WATCHED-1:0] watched;
  string               names      [WATCHED];
  int                  limit      [WATCHED];
  int                  first_known[WATCHED];
  int                  unknown_at [WATCHED];

  assign watched = {
    o_tdo_en,
    o_pready,
    o_pslverr,
    o_fuse_sense,
    o_fuse_pgm,
    o_irq,
    o_repair_valid,
    o_busy,
    o_done,
    o_fail,
    macro_ce,
    macro_we,
    o_test_mode
  };

  initial begin
    for (int k = 0; k < WATCHED; k++) begin
      limit[k] = 1;
      first_known[k] = -1;
      unknown_at[k] = -1;
    end
    for (int i = 0; i < N; i++) begin
      names[i] = $sformatf("o_test_mode[%0d]", i);
      names[N+i] = $sformatf("fakeram %0d we_in", i);
      names[2*N+i] = $sformatf("fakeram %0d ce_in", i);
    end
    names[3*N]   = "o_fail";
    names[3*N+1] = "o_done";
    names[3*N+2] = "o_busy";
    names[3*N+3] = "o_repair_valid";
    names[3*N+4] = "o_irq";
    names[3*N+5] = "o_fuse_pgm";
    names[3*N+6] = "o_fuse_sense";
    names[3*N+7] = "o_pslverr";
    names[3*N+8] = "o_pready";
    names[3*N+9] = "o_tdo_en";
    limit[3*N+9] = 0;
  end

  // CLOCKS
  int cycle;

  initial begin
    i_clk = 1'b0;
    forever #(CLK_PERIOD / 2) i_clk = ~i_clk;
  end

  // With +tck_still, TCK stays low from power-up until the core resets and
  // i_trst_n are over
  bit tck_still;
  bit tck_run;

  initial begin
    tck_still = $test$plusargs("tck_still");
    tck_run = !tck_still;
    i_tck = 1'b0;
    wait (tck_run);
    #(TCK_PHASE);
    forever #(TCK_PERIOD / 2) i_tck = ~i_tck;
  end

  initial cycle = 0;
  always @(posedge i_clk) cycle <= cycle + 1;

  // SAMPLING
  // Outputs are sampled in the middle of each i_clk cycle, after the rising
  // edge has settled and before the testbench moves its inputs.
  task automatic sample (input int at);
    for (int k = 0; k < WATCHED; k++) begin
      if ($isunknown(watched[k])) begin
        if (first_known[k] >= 0 && unknown_at[k] < 0) unknown_at[k] = at;
      end else if (first_known[k] < 0) begin
        first_known[k] = at;
      end
    end
  endtask

  initial begin
    #1;
    sample (0);
  end

  always @(negedge i_clk) sample (cycle);

  // APB HOST
  // Inputs change one picosecond after the falling edge of i_clk, PREADY is
  // read a quarter period later, before the rising edge that completes the
  // transfer.
  int errors;

  task automatic apb(input bit write, input logic [9:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    int waits;
    @(negedge i_clk);
    #1;
    i_psel = 1'b1;
    i_penable = 1'b0;
    i_pwrite = write;
    i_paddr = {addr, 2'b00};
    i_pwdata = wdata;
    i_pstrb = 4'hF;
    @(negedge i_clk);
    #1;
    i_penable = 1'b1;
    waits = 0;
    forever begin
      #(CLK_PERIOD / 4);
      if (o_pready === 1'b1 || waits > 1000) break;
      waits++;
      @(negedge i_clk);
      #1;
    end
    rdata = o_prdata;
    if (o_pready !== 1'b1 || o_pslverr !== 1'b0) begin
      $display("FAIL apb %s 0x%03h: pready %b pslverr %b after %0d waits",
               write ? "write" : "read", addr, o_pready, o_pslverr, waits);
      errors++;
    end
    @(negedge i_clk);
    #1;
    i_psel = 1'b0;
    i_penable = 1'b0;
  endtask

  // TAP HOST
  // TMS and TDI change on the falling edge of TCK and TDO is read on the rising edge.
  task automatic tap_bit(input logic tms, input logic tdi, output logic tdo);
    @(negedge i_tck);
    i_tms = tms;
    i_tdi = tdi;
    @(posedge i_tck);
    tdo = o_tdo;
  endtask

  // Scans start and end in Run-Test/Idle
  task automatic tap_scan(input bit ir, input int bits, input logic [63:0] value,
                          output logic [63:0] captured);
    logic tdo;
    captured = '0;
    tap_bit(1'b1, 1'b0, tdo);
    if (ir) tap_bit(1'b1, 1'b0, tdo);
    tap_bit(1'b0, 1'b0, tdo);
    tap_bit(1'b0, 1'b0, tdo);
    for (int i = 0; i < bits; i++) begin
      tap_bit(i == bits - 1, value[i], tdo);
      captured[i] = tdo;
    end
    tap_bit(1'b1, 1'b0, tdo);
    tap_bit(1'b0, 1'b0, tdo);
  endtask

  task automatic tap_idle(input int cycles);
    logic tdo;
    for (int i = 0; i < cycles; i++) tap_bit(1'b0, 1'b0, tdo);
  endtask

  // Register read through the bridge: launch, idle, then poll while pending
  task automatic tap_read(input logic [9:0] addr, output logic [63:0] response);
    logic [63:0] captured;
    int          polls;
    tap_scan(1'b1, IR_W, 64'(IR_REGACC), captured);
    tap_scan(1'b0, REGACC_W, {20'd0, 1'b1, 1'b0, addr, 32'd0}, captured);
    polls = 0;
    do begin
      tap_idle(TAP_MIN_IDLE);
      tap_scan(1'b0, REGACC_W, '0, response);
      polls++;
    end while (response[RESP_PENDING] !== 1'b0 && polls < 64);
  endtask

  // SEQUENCE
  int passed;
  int failed;
  int release_cycle;

  // RUN SELECTION
  // +march_sel=<hex> selects the instances of the March C- run (instance 3 by
  // default), +expect_fail=<hex> the instances that carry a stuck-at fault.
  logic [N-1:0] march_sel;
  logic [N-1:0] expect_fail;
  int unsigned march_limit;

  initial begin
    march_sel   = N'(8'h08);
    expect_fail = '0;
    void'($value$plusargs("march_sel=%h", march_sel));
    void'($value$plusargs("expect_fail=%h", expect_fail));
    march_limit = 0;
    for (int i = 0; i < N; i++) begin
      if (march_sel[i] && 10 * depth_of(i) + 64 > march_limit) march_limit = 10 * depth_of(i) + 64;
    end
  end

  task automatic result(input bit ok, input string text);
    if (ok) begin
      passed++;
      $display("PASS %s", text);
    end else begin
      failed++;
      $display("FAIL %s", text);
    end
    $fflush;
  endtask

  initial begin
    logic  [31:0] rdata;
    logic  [31:0] status;
    logic  [63:0] response;
    logic         tdo;
    string        known_text;
    string        again_text;
    int           start_cycle;
    int           polls;

    passed = 0;
    failed = 0;
    errors = 0;

    // Inputs known from the start, resets low
    i_rst_n = 1'b0;
    i_por_n = 1'b0;
    i_trst_n = 1'b0;
    i_tms = 1'b1;
    i_tdi = 1'b0;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    i_fuse_rdata = '0;
    i_fn_ce = '0;
    i_fn_we = '0;
    i_fn_addr = '0;
    i_fn_wdata = '0;

    // The core resets end after a fixed number of core cycles, whether TCK
    // runs or not. i_trst_n alone holds the TCK side of the bridge, so the core
    // sees a known request level in either case.
    repeat (RESET_CYCLES) @(posedge i_clk);
    @(negedge i_clk);
    #1;
    i_rst_n = 1'b1;
    i_por_n = 1'b1;
    release_cycle = cycle;
    if (tck_still) begin
      repeat (STILL_CYCLES) @(posedge i_clk);
      @(negedge i_clk);
      i_trst_n = 1'b1;
      repeat (4) @(posedge i_clk);
      tck_run = 1'b1;
    end else begin
      @(negedge i_tck);
      i_trst_n = 1'b1;
    end

    // IDCODE through the TAP, which also drives o_tdo_en both ways. After a
    // TRST with TCK still, TMS 0, 1, 0, 0 reaches Shift-DR from the first edge.
    if (!tck_still) begin
      for (int i = 0; i < 5; i++) tap_bit(1'b1, 1'b0, tdo);
    end
    tap_idle(1);
    tap_scan(1'b0, 32, '0, response);
    result(response[31:0] === IDCODE, $sformatf(
           "IDCODE 0x%08h%s", response[31:0], tck_still ? " after TCK stood still" : ""));

    // Power-on load of a blank fuse array
    polls = 0;
    do begin
      repeat (100) @(posedge i_clk);
      apb(1'b0, REG_STATUS, '0, status);
      polls++;
    end while (status[STATUS_FUSE_BUSY] !== 1'b0 && polls * 100 < 2 * LOAD_LIMIT);
    result(status[STATUS_FUSE_BUSY] === 1'b0, $sformatf(
           "power-on load ended by cycle %0d, STATUS 0x%08h", cycle, status));

    apb(1'b0, REG_ID, '0, rdata);
    result(rdata === ID_VALUE, $sformatf("ID 0x%08h over APB", rdata));

    // The bridge synchronizers have no reset and start at X
    tap_read(REG_ID, response);
    result(
        response[RESP_DONE] === 1'b1 && response[RESP_ERROR] === 1'b0 &&
           response[RESP_CORE_RESET] === 1'b0 && response[RESP_MET_RESET] === 1'b0 &&
           response[31:0] === ID_VALUE,
        $sformatf("ID over the TAP bridge, response 0x%011h", response[REGACC_W-1:0]));

    // March C- with the done interrupt enabled
    apb(1'b1, REG_IRQ_EN, 32'h1, rdata);
    apb(1'b1, REG_INST_SEL, 32'(march_sel), rdata);
    apb(1'b1, REG_MODE, MARCH_CM, rdata);
    apb(1'b1, REG_CTRL, 32'h1, rdata);
    start_cycle = cycle;
    repeat (4) @(posedge i_clk);
    while (!(o_done === 1'b1 && o_busy === 1'b0) && cycle - start_cycle < 2 * march_limit) begin
      @(posedge i_clk);
    end
    @(negedge i_clk);
    result(o_done === 1'b1 && o_fail === (expect_fail != '0) && o_irq === 1'b1, $sformatf(
           "March C- on 0x%02h: done %b fail %b irq %b", march_sel, o_done, o_fail, o_irq));
    apb(1'b0, REG_STATUS, '0, status);
    result(
        status[STATUS_DONE] === 1'b1 && status[STATUS_FAIL] === (expect_fail != '0) &&
           status[STATUS_ERROR] === 1'b0,
        $sformatf("STATUS 0x%08h after the run", status));
    apb(1'b0, REG_INST_FAIL, '0, rdata);
    result(rdata === 32'(expect_fail), $sformatf(
           "INST_FAIL 0x%08h, expected 0x%08h", rdata, 32'(expect_fail)));
    for (int i = 0; i < N; i++) begin
      apb(1'b0, REG_FAIL_COUNT + 10'(i), '0, rdata);
      result(!$isunknown(rdata) && (expect_fail[i] ? rdata != 0 : rdata == 0), $sformatf(
             "FAIL_COUNT[%0d] %0d", i, rdata));
    end
    apb(1'b0, REG_RUN_CYCLES, '0, rdata);
    result(!$isunknown(rdata) && rdata <= march_limit, $sformatf(
           "RUN_CYCLES %0d, 10N + 64 = %0d", rdata, march_limit));
    result(errors == 0, $sformatf("%0d APB transfers without PREADY or with PSLVERR", errors));
    repeat (10) @(posedge i_clk);
    @(negedge i_clk);
    #1;

    // First known cycle of each control output
    $display("%-20s %6s %12s %12s", "output", "limit", "first known", "X again at");
    for (int k = WATCHED - 1; k >= 0; k--) begin
      known_text = "never";
      again_text = "-";
      if (first_known[k] >= 0) known_text = $sformatf("%0d", first_known[k]);
      if (unknown_at[k] >= 0) again_text = $sformatf("%0d", unknown_at[k]);
      $display("%-20s %6d %12s %12s", names[k], limit[k], known_text, again_text);
    end
    for (int k = WATCHED - 1; k >= 0; k--) begin
      again_text = "";
      if (unknown_at[k] >= 0) again_text = $sformatf(", unknown again at cycle %0d", unknown_at[k]);
      result(first_known[k] >= 0 && first_known[k] <= limit[k] && unknown_at[k] < 0, $sformatf(
             "%s known from cycle %0d (limit %0d)%s", names[k], first_known[k], limit[k], again_text
             ));
    end

    $display("core resets released after cycle %0d, %0d cycles simulated", release_cycle, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
