// Unit testbench for the register file and the APB slave.
module tb_ctrl_regfile;
  import cmb_pkg::*;

  localparam int unsigned N = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned F = fabric_levels(N);
  localparam int unsigned R = 3 + 2 * F;  // served to answer

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic por_n = 1'b0;

  always #5 clk = ~clk;

  // SEQUENCER AND UNIT STATUS
  logic                          seq_busy = 1'b0;
  logic                          done_pulse = 1'b0;
  err_code_e                     err_code = ERR_NONE;
  logic                          aborted = 1'b0;
  logic                          stopped = 1'b0;
  logic        [       PC_W-1:0] pc = '0;
  logic        [            2:0] stack_depth = '0;
  logic        [     STEP_W-1:0] steps = '0;
  logic        [          N-1:0] group = '0;
  logic        [          N-1:0] overweight = '0;
  logic        [          N-1:0] fail_vec = '0;

  // DUT 1, both master ports driven directly
  logic                          t_req = 1'b0;
  logic                          t_write = 1'b0;
  logic        [ REG_ADDR_W-1:0] t_addr = '0;
  logic        [ REG_DATA_W-1:0] t_wdata = '0;
  logic                          t_gnt;
  logic                          t_ack;
  logic        [ REG_DATA_W-1:0] t_rdata;
  logic                          t_err;
  logic                          a_req = 1'b0;
  logic                          a_write = 1'b0;
  logic        [ REG_ADDR_W-1:0] a_addr = '0;
  logic        [ REG_DATA_W-1:0] a_wdata = '0;
  logic                          a_gnt;
  logic                          a_ack;
  logic        [ REG_DATA_W-1:0] a_rdata;
  logic                          a_err;

  logic                          start;
  logic                          mem_start;
  logic                          abort;
  logic                          resume;
  mode_reg_t                     mode;
  logic        [     STEP_W-1:0] step_budget;
  logic                          ucode_we;
  logic        [       PC_W-1:0] ucode_addr;
  logic        [    INSTR_W-1:0] ucode_wdata;
  logic        [           17:0] byte_mask;
  logic        [          N-1:0] inst_sel;
  logic        [   BUDGET_W-1:0] toggle_budget;
  logic                          irq;
  status_reg_t                   status;

  // Owner and count tree models, below
  reg_req_t                      reg_req;
  reg_rsp_t                      owner_rsp;
  logic                          owner_busy;
  cnt_req_t                      cnt_req;
  logic        [WRAP_WORD_W-1:0] cnt_up              [F+1];

  /* verilator lint_off PINCONNECTEMPTY */
  cmb_regfile u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_tap_req      (t_req),
      .i_tap_write    (t_write),
      .i_tap_addr     (t_addr),
      .i_tap_wdata    (t_wdata),
      .o_tap_gnt      (t_gnt),
      .o_tap_ack      (t_ack),
      .o_tap_rdata    (t_rdata),
      .o_tap_err      (t_err),
      .i_apb_req      (a_req),
      .i_apb_write    (a_write),
      .i_apb_addr     (a_addr),
      .i_apb_wdata    (a_wdata),
      .o_apb_gnt      (a_gnt),
      .o_apb_ack      (a_ack),
      .o_apb_rdata    (a_rdata),
      .o_apb_err      (a_err),
      .o_start        (start),
      .o_mem_start    (mem_start),
      .o_abort        (abort),
      .o_resume       (resume),
      .o_mode         (mode),
      .o_step_budget  (step_budget),
      .o_ucode_we     (ucode_we),
      .o_ucode_addr   (ucode_addr),
      .o_ucode_wdata  (ucode_wdata),
      .o_byte_mask    (byte_mask),
      .o_inst_sel     (inst_sel),
      .o_toggle_budget(toggle_budget),
      .i_busy         (seq_busy),
      .i_done_pulse   (done_pulse),
      .i_err_code     (err_code),
      .i_aborted      (aborted),
      .i_stopped_diag (stopped),
      .i_pc           (pc),
      .i_stack_depth  (stack_depth),
      .i_steps        (steps),
      .i_group        (group),
      .i_overweight   (overweight),
      .i_fail_vec     (fail_vec),
      .i_repair_valid (1'b0),
      .i_pass_start   (1'b0),
      .i_ra_valid     (1'b0),
      .i_fuse_busy    (owner_busy),
      .i_chain_busy   (1'b0),
      .i_fuse_irq     (1'b0),
      .i_rom_mismatch (1'b0),
      .o_cnt_req      (cnt_req),
      .i_cnt          (cnt_up[F]),
      .o_reg_req      (reg_req),
      .i_diag_rsp     ('0),
      .i_repair_rsp   ('0),
      .i_fuse_rsp     (owner_rsp),
      .i_rom_rsp      ('0),
      .o_irq          (irq),
      .o_status       (status)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DUT 2, APB slave in front of a second register file
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          11:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = 4'hF;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  p_req;
  logic                  p_write;
  logic [REG_ADDR_W-1:0] p_addr;
  logic [REG_DATA_W-1:0] p_wdata;
  logic                  p_gnt;
  logic                  p_ack;
  logic [REG_DATA_W-1:0] p_rdata;
  logic                  p_err;
  logic [         N-1:0] p_inst_sel;
  logic                  p_tap_req = 1'b0;
  logic                  p_tap_gnt;

  cmb_apb_slave u_apb (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_por_n    (por_n),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (3'b000),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_req      (p_req),
      .o_req_write(p_write),
      .o_req_addr (p_addr),
      .o_req_wdata(p_wdata),
      .i_gnt      (p_gnt),
      .i_ack      (p_ack),
      .i_ack_rdata(p_rdata),
      .i_ack_err  (p_err)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  cmb_regfile u_dut_apb (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_tap_req      (p_tap_req),
      .i_tap_write    (1'b0),
      .i_tap_addr     (REG_ID),
      .i_tap_wdata    ('0),
      .o_tap_gnt      (p_tap_gnt),
      .o_tap_ack      (),
      .o_tap_rdata    (),
      .o_tap_err      (),
      .i_apb_req      (p_req),
      .i_apb_write    (p_write),
      .i_apb_addr     (p_addr),
      .i_apb_wdata    (p_wdata),
      .o_apb_gnt      (p_gnt),
      .o_apb_ack      (p_ack),
      .o_apb_rdata    (p_rdata),
      .o_apb_err      (p_err),
      .o_start        (),
      .o_mem_start    (),
      .o_abort        (),
      .o_resume       (),
      .o_mode         (),
      .o_step_budget  (),
      .o_ucode_we     (),
      .o_ucode_addr   (),
      .o_ucode_wdata  (),
      .o_byte_mask    (),
      .o_inst_sel     (p_inst_sel),
      .o_toggle_budget(),
      .i_busy         (1'b0),
      .i_done_pulse   (1'b0),
      .i_err_code     (ERR_NONE),
      .i_aborted      (1'b0),
      .i_stopped_diag (1'b0),
      .i_pc           ('0),
      .i_stack_depth  ('0),
      .i_steps        ('0),
      .i_group        ('0),
      .i_overweight   ('0),
      .i_fail_vec     ('0),
      .i_repair_valid (1'b0),
      .i_pass_start   (1'b0),
      .i_ra_valid     (1'b0),
      .i_fuse_busy    (1'b0),
      .i_chain_busy   (1'b0),
      .i_fuse_irq     (1'b0),
      .i_rom_mismatch (1'b0),
      .o_cnt_req      (),
      .i_cnt          ('0),
      .o_reg_req      (),
      .i_diag_rsp     ('0),
      .i_repair_rsp   ('0),
      .i_fuse_rsp     ('0),
      .i_rom_rsp      ('0),
      .o_irq          (),
      .o_status       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OWNER MODEL
  // One option-block register, answering as every owner must: the request is
  // registered with no logic in front, judged and performed in the next cycle,
  // and answered from a register in the cycle after, for one cycle only. A
  // write with bit 0 set (a LOAD) is refused while a run or an earlier LOAD is
  // busy, and keeps the owner busy for OWNER_BUSY_CYCLES.
  localparam logic [REG_ADDR_W-1:0] OWNER_ADDR = REG_FUSE_BASE + 10'd1;
  localparam int OWNER_BUSY_CYCLES = 8 * R;

  reg_req_t owner_req_q;
  int       owner_busy_left;
  int       owner_loads;  // LOADs performed since time 0

  assign owner_busy = (owner_busy_left != 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_req_q     <= '0;
      owner_rsp       <= '0;
      owner_busy_left <= 0;
    end else begin
      owner_req_q <= reg_req;
      owner_rsp   <= '0;
      if (owner_busy_left != 0) owner_busy_left <= owner_busy_left - 1;
      if (owner_req_q.valid && owner_req_q.addr == OWNER_ADDR) begin
        owner_rsp.hit <= 1'b1;
        if (!owner_req_q.write) begin
          owner_rsp.rdata <= {31'd0, owner_busy};
        end else if (owner_req_q.wdata[0] && (status.busy || owner_busy)) begin
          owner_rsp.err <= 1'b1;
        end else if (owner_req_q.wdata[0]) begin
          owner_busy_left <= OWNER_BUSY_CYCLES;
          owner_loads     <= owner_loads + 1;
        end
      end
    end
  end

  // WORD TREE MODEL
  // F fan-out registers, one answer register per wrapper, F OR-tree registers.
  // load_counts sets every wrapper count, bump counts up instance 1. Every
  // other word of a wrapper answers word_value(), except SIG_TEST[1][1], which
  // counts cycles, and TSTATE, which is the content-lost bit. A wrapper answers
  // any word it is asked for, so a request for an unused word shows in the read.
  localparam logic [3:0] LIVE_WORD = WORD_SIG_TEST + 4'd1;

  cnt_req_t                   cnt_down           [F+1];
  logic     [ FAIL_CNT_W-1:0] wrap_count         [  N];
  logic     [ FAIL_CNT_W-1:0] load_value         [  N];
  logic                       load_counts = 1'b0;
  logic                       bump = 1'b0;
  logic     [          N-1:0] lost = '0;
  logic     [          N-1:0] set_lost = '0;
  logic     [WRAP_WORD_W-1:0] live_word = '0;

  function automatic logic [WRAP_WORD_W-1:0] word_value(input int inst, input int word);
    return 32'hA000_0000 | 32'(inst << 8) | 32'(word);
  endfunction

  always_comb cnt_down[0] = cnt_req;

  always @(posedge clk) begin
    automatic logic [WRAP_WORD_W-1:0] answer = '0;
    for (int k = 1; k <= F; k++) cnt_down[k] <= rst_n ? cnt_down[k-1] : '0;
    for (int i = 0; i < N; i++) begin
      if (cnt_down[F].valid && cnt_down[F].inst == INST_W'(i)) begin
        if (cnt_down[F].word == WORD_FAIL_COUNT) answer |= 32'(wrap_count[i]);
        else if (cnt_down[F].word == WORD_TSTATE) answer |= 32'(lost[i]);
        else if (i == 1 && cnt_down[F].word == LIVE_WORD) answer |= live_word;
        else answer |= word_value(i, int'(cnt_down[F].word));
        if (cnt_down[F].lost_clear) lost[i] <= 1'b0;
      end
      if (set_lost[i]) lost[i] <= 1'b1;
      if (!rst_n || cnt_down[F].clear) wrap_count[i] <= '0;
      else if (load_counts) wrap_count[i] <= load_value[i];
      else if (bump && i == 1) wrap_count[i] <= wrap_count[i] + 1'b1;
    end
    live_word <= live_word + 1'b1;
    cnt_up[0] <= rst_n ? answer : '0;
    for (int k = 1; k <= F; k++) cnt_up[k] <= rst_n ? cnt_up[k-1] : '0;
  end

  // Word requests as they reach the wrappers, and the cycle of each
  cnt_req_t                      word_reqs       [$];
  int                            word_req_cycles [$];
  int                            clears_seen = 0;

  // Count of instance 1 and the live word held in each cycle, sampled after
  // the falling edge
  int unsigned                   count_seen      [int];
  logic        [WRAP_WORD_W-1:0] live_seen       [int];

  // CASE BOOKKEEPING
  int                            n_pass = 0;
  int                            n_fail = 0;
  bit                            case_ok;
  string                         case_name;

  task automatic begin_case(input string name);
    case_name = name;
    case_ok   = 1'b1;
  endtask

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      case_ok = 1'b0;
      $display("FAIL %s: %s", case_name, what);
    end
  endtask

  task automatic end_case();
    if (case_ok) n_pass++;
    else n_fail++;
    $display("%s %s", case_ok ? "PASS" : "FAIL", case_name);
  endtask

  // MASTER TASKS
  // Inputs change after the falling edge, outputs are read 1 ns later. A
  // master holds its request until the grant, which comes in the cycle after
  // the one in which the access is served.
  int cycle = 0;
  int last_served;  // cycle in which the last TAP transfer was served

  always @(posedge clk) cycle++;

  task automatic tap_xfer(input bit is_write, input logic [REG_ADDR_W-1:0] addr,
                          input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    int guard = 0;
    @(negedge clk);
    t_req   = 1'b1;
    t_write = is_write;
    t_addr  = addr;
    t_wdata = wdata;
    #1;
    while (!t_gnt) begin
      @(negedge clk);
      #1;
    end
    last_served = cycle - 1;
    t_req = 1'b0;
    do begin
      @(negedge clk);
      #1;
      guard++;
    end while (!t_ack && guard < 4 * R);
    check(t_ack && cycle - last_served == R, $sformatf(
          "tap ack %0d cycles after service, expected %0d", cycle - last_served, R));
    rdata = t_rdata;
    err   = t_err;
  endtask

  task automatic rd(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] rdata, output bit err);
    tap_xfer(1'b0, addr, '0, rdata, err);
  endtask

  task automatic wr(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] wdata, output bit err);
    logic [31:0] unused_rdata;
    tap_xfer(1'b1, addr, wdata, unused_rdata, err);
  endtask

  // One access through the APB master port of the first register file
  task automatic apb_port_xfer(input bit is_write, input logic [REG_ADDR_W-1:0] addr,
                               input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    int served;
    @(negedge clk);
    a_req   = 1'b1;
    a_write = is_write;
    a_addr  = addr;
    a_wdata = wdata;
    #1;
    while (!a_gnt) begin
      @(negedge clk);
      #1;
    end
    served = cycle - 1;
    a_req  = 1'b0;
    do begin
      @(negedge clk);
      #1;
    end while (!a_ack && cycle - served < 4 * R);
    check(a_ack && cycle - served == R, $sformatf("apb ack %0d cycles after service", cycle - served
          ));
    rdata = a_rdata;
    err   = a_err;
  endtask

  // TAP and APB raise one access each in the same cycle. Each drops its
  // request at its grant, and the answers are returned with the order.
  task automatic both_xfer(input logic [REG_ADDR_W-1:0] t_address, input logic [31:0] t_data,
                           input logic [REG_ADDR_W-1:0] a_address, input logic [31:0] a_data,
                           output bit t_error, output bit a_error, output bit tap_first);
    @(negedge clk);
    clear_log();
    t_req   = 1'b1;
    t_write = 1'b1;
    t_addr  = t_address;
    t_wdata = t_data;
    a_req   = 1'b1;
    a_write = 1'b1;
    a_addr  = a_address;
    a_wdata = a_data;
    t_error = 1'b0;
    a_error = 1'b0;
    repeat (3 * R) begin
      @(negedge clk);
      #1;
      if (t_gnt) t_req = 1'b0;
      if (a_gnt) a_req = 1'b0;
      if (t_ack) t_error = t_err;
      if (a_ack) a_error = a_err;
    end
    t_write = 1'b0;
    a_write = 1'b0;
    check(tap_served.size() == 1 && apb_served.size() == 1, "each access served once");
    check(tap_acked.size() == 1 && apb_acked.size() == 1, "each access answered once");
    tap_first = (tap_served.size() == 1) && (apb_served.size() == 1)
                && (tap_served[0] < apb_served[0]);
    if (tap_served.size() == 1 && apb_served.size() == 1) begin
      check((tap_first ? apb_served[0] - tap_served[0] : tap_served[0] - apb_served[0]) == R,
            "second access served R cycles after the first");
    end
  endtask

  task automatic expect_read(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] value,
                             input string what);
    logic [31:0] rdata;
    bit err;
    rd(addr, rdata, err);
    check(!err && rdata == value, $sformatf(
          "%s read 0x%08x err %0d, expected 0x%08x", what, rdata, err, value));
  endtask

  task automatic expect_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] value,
                              input bit exp_err, input string what);
    bit err;
    wr(addr, value, err);
    check(err == exp_err, $sformatf("%s write err %0d, expected %0d", what, err, exp_err));
  endtask

  // Setup phase of an APB transfer in the current cycle
  task automatic apb_setup(input bit is_write, input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
  endtask

  // Access cycles with PREADY low in the last transfer
  int apb_waits;

  // Access phase opens in the current cycle: waits up to 50 cycles for PREADY,
  // returns PRDATA and PSLVERR, and leaves the bus in the cycle after PREADY
  task automatic apb_access(output logic [31:0] rdata, output bit slverr);
    apb_waits = 0;
    #1;
    while (!pready && apb_waits < 50) begin
      @(negedge clk);
      #1;
      apb_waits++;
    end
    check(pready, "apb transfer completes");
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
  endtask

  task automatic apb_finish(output logic [31:0] rdata, output bit slverr);
    apb_access(rdata, slverr);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_xfer(input bit is_write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    apb_setup(is_write, addr, wdata, strb);
    @(negedge clk);
    penable = 1'b1;
    apb_finish(rdata, err);
  endtask

  // The first reset is a power-on reset, later ones are core resets alone.
  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
  endtask

  // Sequencer stand-in, done after a fixed number of cycles
  int start_seen = 0;
  int mem_start_seen = 0;
  int abort_seen = 0;
  int resume_seen = 0;

  always @(posedge clk) begin
    if (start) start_seen++;
    if (mem_start) mem_start_seen++;
    if (mem_start != (start && mode.src != SRC_ROM_TEST)) mem_start_seen += 100;
    if (abort) abort_seen++;
    if (resume) resume_seen++;
  end

  task automatic finish_run(input err_code_e code, input bit was_aborted);
    @(negedge clk);
    done_pulse = 1'b1;
    err_code   = code;
    aborted    = was_aborted;
    @(negedge clk);
    done_pulse = 1'b0;
    seq_busy   = 1'b0;
  endtask

  // GRANT AND ACK LOG
  // Served and answered cycles of every access, and the count of instance 1
  int tap_served[$];
  int apb_served[$];
  int tap_acked [$];
  int apb_acked [$];

  always @(negedge clk) begin
    #1;
    if (t_gnt) tap_served.push_back(cycle - 1);
    if (a_gnt) apb_served.push_back(cycle - 1);
    if (t_ack) tap_acked.push_back(cycle);
    if (a_ack) apb_acked.push_back(cycle);
    count_seen[cycle] = 32'(wrap_count[1]);
    live_seen[cycle]  = live_word;
    if (cnt_down[F].valid) begin
      word_reqs.push_back(cnt_down[F]);
      word_req_cycles.push_back(cycle);
    end
    if (cnt_req.clear) clears_seen++;
  end

  task automatic clear_log();
    tap_served.delete();
    apb_served.delete();
    tap_acked.delete();
    apb_acked.delete();
  endtask

  // TRANSPARENT RUN HELPERS
  localparam logic [31:0] M_TRANSPARENT = 32'h0002_0000;
  localparam logic [31:0] M_RETEST = 32'h0001_0000;
  localparam logic [31:0] M_STOP = 32'h0000_3800;  // stop after four records
  localparam logic [31:0] M_ROM = 32'h0000_0003;
  localparam logic [31:0] M_TRANS_MARCH = 32'h0000_0011;  // src 1, alg 4

  // A START refused for its MODE or a busy unit: error answer, START_ERR as
  // given, and no start, clear, status or interrupt change
  task automatic expect_start_refused(input logic [31:0] ctrl, input logic [3:0] start_err,
                                      input string what);
    logic [31:0] status_before;
    logic [31:0] irq_before;
    logic [31:0] fail_before;
    int starts;
    int mem_starts;
    int clears;
    rd(REG_STATUS, status_before, err);
    rd(REG_IRQ_STATUS, irq_before, err);
    rd(REG_INST_FAIL, fail_before, err);
    starts = start_seen;
    mem_starts = mem_start_seen;
    clears = clears_seen;
    expect_write(REG_CTRL, ctrl, 1'b1, {what, ", START"});
    repeat (2 * R) @(negedge clk);
    check(start_seen == starts && mem_start_seen == mem_starts, {what, ": start pulse"});
    check(clears_seen == clears, {what, ": count clear"});
    expect_read(REG_START_ERR, 32'(start_err), {what, ", START_ERR"});
    // fuse_busy may fall meanwhile
    rd(REG_STATUS, value, err);
    check(!err && (value & ~32'h0004_0000) == (status_before & ~32'h0004_0000), $sformatf(
          "%s, STATUS 0x%08x, was 0x%08x", what, value, status_before));
    expect_read(REG_IRQ_STATUS, irq_before, {what, ", IRQ_STATUS"});
    expect_read(REG_INST_FAIL, fail_before, {what, ", INST_FAIL"});
  endtask

  // Word reads from the first request seen on, with the requests that reach
  // the wrappers
  task automatic word_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] rdata,
                           output bit error, output int requests);
    word_reqs.delete();
    word_req_cycles.delete();
    rd(addr, rdata, error);
    repeat (2) @(negedge clk);
    requests = word_reqs.size();
  endtask

  // TESTS
  logic [31:0] value;
  bit          err;
  int          grant_cycle;
  int          done_cycle;

  // INST_SEL write set up in reset, which is released after access_cycles cycles
  // of its access phase
  task automatic write_across_reset(input logic [31:0] data, input int access_cycles,
                                    input string when);
    apb_setup(1'b1, 12'h014, data, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    repeat (access_cycles) @(negedge clk);
    rst_n = 1'b1;
    apb_finish(value, err);
    check(!err && apb_waits == R, $sformatf(
          "transfer set up inside %s, PSLVERR %0d, %0d wait states", when, err, apb_waits));
    check(p_inst_sel == N'(data), $sformatf("transfer set up inside %s writes", when));
  endtask

  initial begin
    do_reset();

    begin_case("reset values");
    expect_read(REG_ID, 32'h434D_4210, "ID");
    expect_read(REG_BUILD, {
                11'd0,
                cmb_cfg_pkg::HAS_TRANSPARENT,
                cmb_cfg_pkg::HAS_APB,
                cmb_cfg_pkg::HAS_ROM,
                cmb_cfg_pkg::HAS_DIAG,
                cmb_cfg_pkg::HAS_REPAIR,
                5'd0,
                3'(cmb_cfg_pkg::NUM_ROM),
                2'd0,
                6'(N)
                }, "BUILD");
    if (N == 8 && cmb_cfg_pkg::HAS_REPAIR && cmb_cfg_pkg::HAS_DIAG && cmb_cfg_pkg::HAS_ROM
        && cmb_cfg_pkg::HAS_APB && cmb_cfg_pkg::HAS_TRANSPARENT) begin
      expect_read(REG_BUILD, 32'h001F_0108, "BUILD of the default build");
    end
    expect_read(REG_MODE, 32'h0, "MODE");
    expect_read(REG_START_ERR, 32'h0, "START_ERR");
    expect_read(REG_STATUS, 32'h1, "STATUS");
    expect_read(REG_INST_SEL, 32'((64'd1 << N) - 1), "INST_SEL");
    expect_read(REG_TOGGLE_BUDGET, 32'hFFFF, "TOGGLE_BUDGET");
    expect_read(REG_STEP_BUDGET, 32'h0010_0000, "STEP_BUDGET");
    expect_read(REG_CTRL, 32'h0, "CTRL");
    expect_read(REG_IRQ_EN, 32'h0, "IRQ_EN");
    expect_read(REG_BYTE_MASK, 32'h3_FFFF, "BYTE_MASK");
    end_case();

    begin_case("read-write registers");
    expect_write(REG_MODE, 32'hFFFF_FFFF, 1'b0, "MODE");
    // retest needs the repair option, the stop fields the diagnostics option
    // and transparent the transparent option
    expect_read(REG_MODE,
                32'h0000_001F | (cmb_cfg_pkg::HAS_REPAIR ? 32'h0001_0000 : 32'h0)
                | (cmb_cfg_pkg::HAS_DIAG ? 32'h0000_F800 : 32'h0)
                | (cmb_cfg_pkg::HAS_TRANSPARENT ? 32'h0002_0000 : 32'h0),
                "MODE reserved bits read zero");
    check(mode.transparent == cmb_cfg_pkg::HAS_TRANSPARENT, "transparent bit at the output");
    expect_write(REG_MODE, 32'h0, 1'b0, "MODE");
    expect_write(REG_TOGGLE_BUDGET, 32'h1234_0040, 1'b0, "TOGGLE_BUDGET");
    expect_read(REG_TOGGLE_BUDGET, 32'h0040, "TOGGLE_BUDGET");
    check(toggle_budget == 16'h0040, "budget output");
    expect_write(REG_STEP_BUDGET, 32'hDEAD_BEEF, 1'b0, "STEP_BUDGET");
    expect_read(REG_STEP_BUDGET, 32'hDEAD_BEEF, "STEP_BUDGET");
    expect_write(REG_BYTE_MASK, 32'hFFF3_0005, 1'b0, "BYTE_MASK");
    expect_read(REG_BYTE_MASK, 32'h3_0005, "BYTE_MASK");
    check(byte_mask == 18'h3_0005, "byte mask output");
    expect_write(REG_INST_SEL, 32'h5, 1'b0, "INST_SEL");
    check(inst_sel == N'(5), "inst_sel output");
    end_case();

    begin_case("read-only and unmapped addresses");
    expect_write(REG_ID, 32'h0, 1'b1, "ID");
    expect_write(REG_STATUS, 32'h0, 1'b1, "STATUS");
    expect_write(REG_RUN_CYCLES, 32'h0, 1'b1, "RUN_CYCLES");
    expect_write(REG_FAIL_COUNT, 32'h0, 1'b1, "FAIL_COUNT");
    expect_write(REG_START_ERR, 32'hF, 1'b1, "START_ERR");
    expect_read(REG_START_ERR, 32'h0, "START_ERR after refused write");
    expect_read(REG_ID, 32'h434D_4210, "ID after refused write");
    pc = 6'd45;
    stack_depth = 3'd4;
    expect_read(REG_PC, 32'h0000_042D, "PC and stack depth");
    stack_depth = 3'd0;
    for (int i = 0; i < N; i++) load_value[i] = FAIL_CNT_W'(16'h1000 + i * 7);
    @(negedge clk);
    load_counts = 1'b1;
    @(negedge clk);
    load_counts = 1'b0;
    for (int i = 0; i < N; i++) begin
      expect_read(REG_FAIL_COUNT + 10'(i), 32'(16'h1000 + i * 7), "FAIL_COUNT");
    end
    begin
      automatic
      logic [REG_ADDR_W-1:0]
      holes[$] = '{10'h015, 10'h01F, 10'h040, 10'h060, 10'h0C0, 10'h0E0, 10'h100, 10'h1FF};
      if (!cmb_cfg_pkg::HAS_TRANSPARENT) holes = {holes, 10'h200, 10'h20F, 10'h3FF};
      foreach (holes[k]) begin
        rd(holes[k], value, err);
        check(err && value == 0, $sformatf("read 0x%03x unmapped", holes[k]));
        wr(holes[k], 32'h1, err);
        check(err, $sformatf("write 0x%03x unmapped", holes[k]));
      end
    end
    // FAIL_COUNT entries past the build's instances read 0 and refuse writes
    if (N < 32) begin
      rd(REG_FAIL_COUNT + 10'(N), value, err);
      check(!err && value == 0, $sformatf("read FAIL_COUNT[%0d] past the instances", N));
      wr(REG_FAIL_COUNT + 10'(N), 32'h1, err);
      check(err, $sformatf("write FAIL_COUNT[%0d] past the instances", N));
    end
    end_case();

    begin_case("arbitration, both masters in one cycle");
    begin
      automatic string order = "";
      automatic int    repeats = 0;
      automatic int    served[$];
      @(negedge clk);
      clear_log();
      t_req   = 1'b1;
      t_write = 1'b0;
      t_addr  = REG_ID;
      a_req   = 1'b1;
      a_write = 1'b0;
      a_addr  = REG_TOGGLE_BUDGET;
      // Both masters ask again as soon as they are granted.
      repeat (6 * R) begin
        @(negedge clk);
        #1;
        check(!(t_gnt && a_gnt), "one grant at a time");
        if (t_gnt) order = {order, "T"};
        if (a_gnt) order = {order, "A"};
      end
      t_req = 1'b0;
      a_req = 1'b0;
      repeat (2 * R) @(negedge clk);
      for (int k = 1; k < order.len(); k++) if (order[k] == order[k-1]) repeats++;
      check(order.len() >= 5 && repeats == 0, $sformatf("grants alternate, order %s", order));
      check(order[0] == "A", $sformatf("the master not served last goes first, order %s", order));
      served = {tap_served, apb_served};
      served.sort();
      for (int k = 1; k < served.size(); k++) begin
        check(served[k] - served[k-1] == R, $sformatf(
              "accesses served in cycles %0d and %0d, %0d apart", served[k-1], served[k], R));
      end
      check(tap_acked.size() == tap_served.size() && apb_acked.size() == apb_served.size(),
            "one ack per access");
      foreach (tap_acked[k]) begin
        check(tap_acked[k] - tap_served[k] == R, $sformatf(
              "TAP ack %0d cycles after service", tap_acked[k] - tap_served[k]));
      end
      foreach (apb_acked[k]) begin
        check(apb_acked[k] - apb_served[k] == R, $sformatf(
              "APB ack %0d cycles after service", apb_acked[k] - apb_served[k]));
      end
    end
    end_case();

    begin_case("arbitration after reset, TAP first");
    do_reset();
    clear_log();
    @(negedge clk);
    t_req  = 1'b1;
    t_addr = REG_ID;
    a_req  = 1'b1;
    a_addr = REG_ID;
    #1;
    check(!t_gnt && !a_gnt, "no grant in the cycle of service");
    @(negedge clk);
    #1;
    check(t_gnt && !a_gnt, "TAP wins the first contended cycle after reset");
    t_req = 1'b0;
    repeat (R) @(negedge clk);
    #1;
    check(a_gnt && !t_gnt, "APB served R cycles later");
    a_req = 1'b0;
    repeat (R) @(negedge clk);
    check(tap_served.size() == 1 && apb_served.size() == 1 && apb_served[0] - tap_served[0] == R,
          "TAP then APB, R apart");
    end_case();

    begin_case("no starvation under continuous APB traffic");
    begin
      automatic int raised;
      @(negedge clk);
      clear_log();
      a_req  = 1'b1;
      a_addr = REG_ID;
      repeat (3) @(negedge clk);
      t_req  = 1'b1;
      t_addr = REG_ID;
      raised = cycle;
      #1;
      while (!t_gnt && cycle - raised < 4 * R) begin
        @(negedge clk);
        #1;
      end
      t_req = 1'b0;
      check(t_gnt && cycle - 1 - raised <= R, $sformatf("TAP waited %0d cycles", cycle - 1 - raised
            ));
      a_req = 1'b0;
      repeat (2 * R) @(negedge clk);
    end
    end_case();

    begin_case("same register written by both masters in one cycle");
    @(negedge clk);
    clear_log();
    t_req   = 1'b1;
    t_write = 1'b1;
    t_addr  = REG_STEP_BUDGET;
    t_wdata = 32'h1111;
    a_req   = 1'b1;
    a_write = 1'b1;
    a_addr  = REG_STEP_BUDGET;
    a_wdata = 32'h2222;
    repeat (3 * R) begin
      @(negedge clk);
      #1;
      if (t_gnt) t_req = 1'b0;
      if (a_gnt) a_req = 1'b0;
    end
    t_write = 1'b0;
    a_write = 1'b0;
    check(tap_served.size() == 1 && apb_served.size() == 1, "each write served once");
    if (tap_served.size() == 1 && apb_served.size() == 1) begin
      automatic bit tap_first = tap_served[0] < apb_served[0];
      check((tap_first ? apb_served[0] - tap_served[0] : tap_served[0] - apb_served[0]) == R,
            "second writer served R cycles after the first");
      expect_read(REG_STEP_BUDGET, tap_first ? 32'h2222 : 32'h1111, "later service wins");
    end
    end_case();

    begin_case("UCODE write stream");
    begin
      logic [PC_W-1:0] got_addr[$];
      logic [INSTR_W-1:0] got_data[$];
      logic [INSTR_W-1:0] exp_data[$];
      fork
        begin
          forever begin
            @(posedge clk);
            if (ucode_we) begin
              got_addr.push_back(ucode_addr);
              got_data.push_back(ucode_wdata);
            end
          end
        end
      join_none
      expect_write(REG_UCODE_ADDR, 32'd62, 1'b0, "UCODE_ADDR");
      for (int k = 0; k < 4; k++) begin
        automatic logic [31:0] lo = 32'hA5A5_0000 + 32'(k);
        automatic logic [31:0] hi = 32'hFFFF_1230 + 32'(k);
        expect_write(REG_UCODE_LO, lo, 1'b0, "UCODE_LO");
        expect_write(REG_UCODE_HI, hi, 1'b0, "UCODE_HI");
        exp_data.push_back({hi[15:0], lo});
      end
      repeat (2) @(negedge clk);
      disable fork;
      check(got_addr.size() == 4, $sformatf("%0d entries written", got_addr.size()));
      for (int k = 0; k < got_addr.size() && k < 4; k++) begin
        check(got_addr[k] == PC_W'(62 + k), $sformatf("entry %0d address %0d", k, got_addr[k]));
        check(got_data[k] == exp_data[k], $sformatf("entry %0d data %012x", k, got_data[k]));
      end
      expect_read(REG_UCODE_ADDR, 32'd2, "address wraps 63 to 0");
      expect_read(REG_UCODE_LO, 32'hA5A5_0003, "LO holding register");
      expect_read(REG_UCODE_HI, 32'h1233, "HI holding register");
    end
    end_case();

    begin_case("run, refused writes while busy");
    expect_write(REG_INST_SEL, 32'hFF, 1'b0, "INST_SEL");
    expect_write(REG_STEP_BUDGET, 32'h2222, 1'b0, "STEP_BUDGET");
    expect_write(REG_BYTE_MASK, 32'h3_0005, 1'b0, "BYTE_MASK");
    expect_write(REG_IRQ_EN, 32'h3, 1'b0, "IRQ_EN");
    start_seen = 0;
    mem_start_seen = 0;
    wr(REG_CTRL, 32'h1, err);
    grant_cycle = last_served;
    check(!err, "START accepted while idle");
    @(negedge clk);
    seq_busy = 1'b1;
    check(start_seen == 1, "one start pulse");
    check(mem_start_seen == 1, "one memory-run start pulse with the start pulse");
    expect_read(REG_STATUS, 32'h3, "STATUS busy");
    expect_write(REG_MODE, 32'h2, 1'b1, "MODE");
    expect_write(REG_INST_SEL, 32'h1, 1'b1, "INST_SEL");
    expect_write(REG_TOGGLE_BUDGET, 32'h1, 1'b1, "TOGGLE_BUDGET");
    expect_write(REG_STEP_BUDGET, 32'h1, 1'b1, "STEP_BUDGET");
    expect_write(REG_UCODE_ADDR, 32'h1, 1'b1, "UCODE_ADDR");
    expect_write(REG_UCODE_LO, 32'h1, 1'b1, "UCODE_LO");
    expect_write(REG_UCODE_HI, 32'h1, 1'b1, "UCODE_HI");
    expect_write(REG_BYTE_MASK, 32'h1, 1'b1, "BYTE_MASK");
    expect_write(REG_CTRL, 32'h1, 1'b1, "CTRL.START");
    expect_write(REG_CTRL, 32'h4, 1'b1, "CTRL.RESUME not stopped");
    expect_write(REG_IRQ_EN, 32'h7, 1'b0, "IRQ_EN while busy");
    expect_read(REG_MODE, 32'h0, "MODE unchanged");
    expect_read(REG_INST_SEL, 32'hFF >> (8 - (N < 8 ? N : 8)), "INST_SEL unchanged");
    expect_read(REG_STEP_BUDGET, 32'h2222, "STEP_BUDGET unchanged");
    expect_read(REG_UCODE_ADDR, 32'd2, "UCODE_ADDR unchanged");
    expect_read(REG_BYTE_MASK, 32'h3_0005, "BYTE_MASK unchanged");
    check(start_seen == 1, "refused START makes no pulse");
    // fails during the run
    @(negedge clk);
    fail_vec = N'(5);
    @(negedge clk);
    fail_vec = '0;
    repeat (3) @(negedge clk);
    fail_vec = N'(2);
    steps = 32'd77;
    @(negedge clk);
    fail_vec   = '0;
    done_cycle = cycle;
    @(negedge clk);
    done_pulse = 1'b1;
    err_code   = ERR_STEP_BUDGET;
    done_cycle = cycle;
    @(negedge clk);
    done_pulse = 1'b0;
    seq_busy   = 1'b0;
    err_code   = ERR_NONE;
    expect_read(REG_STATUS, 32'h0000_051D, "STATUS done fail error code 5");
    expect_read(REG_INST_FAIL, 32'h7, "INST_FAIL");
    // accepted in s + 3, done seen from the cycle after the pulse
    expect_read(REG_RUN_CYCLES, 32'(done_cycle + 1 - (grant_cycle + 3)), "RUN_CYCLES");
    expect_read(REG_STEPS, 32'd77, "STEPS");
    expect_read(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS done and error");
    check(irq, "irq raised");
    end_case();

    begin_case("IRQ_STATUS write one to clear");
    expect_write(REG_IRQ_STATUS, 32'h2, 1'b0, "clear error bit");
    expect_read(REG_IRQ_STATUS, 32'h1, "done bit kept");
    check(irq, "irq still raised by done");
    expect_write(REG_IRQ_EN, 32'h2, 1'b0, "mask done");
    @(negedge clk);
    check(!irq, "irq masked");
    expect_write(REG_IRQ_STATUS, 32'hF, 1'b0, "clear all");
    expect_read(REG_IRQ_STATUS, 32'h0, "all clear");
    stopped = 1'b1;
    @(negedge clk);
    stopped = 1'b0;
    expect_read(REG_IRQ_STATUS, 32'h4, "stopped edge sets bit 2");
    expect_write(REG_IRQ_STATUS, 32'h4, 1'b0, "clear stopped");
    end_case();

    begin_case("next START clears sticky status, ABORT and RESUME");
    abort_seen  = 0;
    resume_seen = 0;
    expect_write(REG_CTRL, 32'h2, 1'b0, "ABORT while idle is a no-op");
    @(negedge clk);
    check(abort_seen == 0, "no abort pulse while idle");
    expect_write(REG_CTRL, 32'h1, 1'b0, "START");
    seq_busy = 1'b1;
    expect_read(REG_STATUS, 32'h3, "sticky bits cleared");
    expect_read(REG_INST_FAIL, 32'h0, "INST_FAIL cleared");
    stopped = 1'b1;
    expect_write(REG_CTRL, 32'h4, 1'b0, "RESUME while stopped");
    @(negedge clk);
    check(resume_seen == 1, "resume pulse");
    stopped = 1'b0;
    expect_write(REG_CTRL, 32'h2, 1'b0, "ABORT while busy");
    @(negedge clk);
    check(abort_seen == 1, "abort pulse");
    finish_run(ERR_NONE, 1'b1);
    expect_read(REG_STATUS, 32'h25, "done and aborted");
    end_case();

    if (cmb_cfg_pkg::HAS_ROM) begin
      begin_case("ROM run START gives no memory-run start");
      expect_write(REG_MODE, 32'h3, 1'b0, "MODE ROM test");
      start_seen = 0;
      mem_start_seen = 0;
      expect_write(REG_CTRL, 32'h1, 1'b0, "START of a ROM run");
      seq_busy = 1'b1;
      @(negedge clk);
      check(start_seen == 1 && mem_start_seen == 0, $sformatf(
            "%0d start and %0d memory-run start pulses", start_seen, mem_start_seen));
      finish_run(ERR_NONE, 1'b0);
      expect_write(REG_MODE, 32'h0, 1'b0, "MODE back to the loaded program");
      end_case();
    end

    begin_case("APB read, write, strobe and unmapped errors");
    apb_xfer(1'b0, 12'h000, '0, 4'hF, value, err);
    check(!err && value == 32'h434D_4210, $sformatf("APB ID read 0x%08x", value));
    apb_xfer(1'b1, 12'h014, 32'h3, 4'hF, value, err);
    check(!err, "APB INST_SEL write");
    check(p_inst_sel == N'(3), "INST_SEL written over APB");
    apb_xfer(1'b1, 12'h014, 32'h1, 4'h7, value, err);
    check(err, "PSTRB 0x7 gives PSLVERR");
    check(p_inst_sel == N'(3), "partial strobe writes nothing");
    apb_xfer(1'b0, 12'h016, '0, 4'h0, value, err);
    check(!err && value == 32'h3, "byte offset ignored, strobe ignored on reads");
    apb_xfer(1'b0, 12'h054, '0, 4'hF, value, err);
    check(err, "APB unmapped read");
    end_case();

    begin_case("APB PRDATA 0 for writes and refused transfers");
    // Each refused transfer follows a read, so stale read data would show.
    apb_xfer(1'b0, 12'h000, '0, 4'hF, value, err);
    check(!err && value == 32'h434D_4210, "ID read before the refused write");
    apb_xfer(1'b1, 12'h014, 32'h1, 4'h3, value, err);
    check(err && value == 0, $sformatf("PSTRB 0x3 write returns 0x%08x", value));
    check(p_inst_sel == N'(3), "PSTRB 0x3 write changes nothing");
    apb_xfer(1'b0, 12'h000, '0, 4'hF, value, err);
    apb_xfer(1'b1, 12'h000, 32'h1, 4'hF, value, err);
    check(err && value == 0, $sformatf("read-only ID write returns 0x%08x", value));
    apb_xfer(1'b0, 12'h000, '0, 4'hF, value, err);
    apb_xfer(1'b0, 12'h054, '0, 4'hF, value, err);
    check(err && value == 0, $sformatf("unmapped read returns 0x%08x", value));
    apb_xfer(1'b0, 12'h000, '0, 4'hF, value, err);
    apb_xfer(1'b1, 12'h014, 32'h3, 4'hF, value, err);
    check(!err && value == 0, $sformatf("served write returns 0x%08x", value));
    end_case();

    begin_case("APB wait states, alone and against the TAP");
    apb_xfer(1'b1, 12'h01C, 32'hA5C3_5A3C, 4'hF, value, err);
    check(!err && apb_waits == R, $sformatf("write, %0d wait states", apb_waits));
    apb_xfer(1'b0, 12'h01C, '0, 4'hF, value, err);
    check(!err && value == 32'hA5C3_5A3C, $sformatf("STEP_BUDGET read 0x%08x", value));
    check(apb_waits == R, $sformatf("read, %0d wait states", apb_waits));
    apb_xfer(1'b1, 12'h01C, 32'h1, 4'hE, value, err);
    check(err && apb_waits == 1, $sformatf("PSTRB 0xE write, %0d wait states", apb_waits));
    // APB was served last, so a TAP request in the first access cycle goes first
    @(negedge clk);
    apb_setup(1'b0, 12'h01C, '0, 4'hF);
    @(negedge clk);
    penable   = 1'b1;
    p_tap_req = 1'b1;
    fork
      begin
        @(negedge clk);
        #1;
        check(p_tap_gnt && !p_gnt, "TAP served in the first access cycle");
      end
    join_none
    apb_finish(value, err);
    check(!err && value == 32'hA5C3_5A3C, $sformatf("read against the TAP 0x%08x", value));
    check(apb_waits == 2 * R, $sformatf("read against the TAP, %0d wait states", apb_waits));
    @(negedge clk);
    apb_setup(1'b1, 12'h01C, 32'h1, 4'h0);
    @(negedge clk);
    penable = 1'b1;
    apb_finish(value, err);
    check(err && apb_waits == 1, $sformatf(
          "PSTRB 0x0 write against the TAP, %0d wait states", apb_waits));
    p_tap_req = 1'b0;
    apb_xfer(1'b0, 12'h01C, '0, 4'hF, value, err);
    check(!err && value == 32'hA5C3_5A3C, "refused writes left STEP_BUDGET unchanged");
    end_case();

    begin_case("APB back to back, each setup in the cycle after PREADY");
    begin
      automatic logic [31:0] got     [5];
      automatic bit          slverr  [5];
      automatic int          waits   [5];
      automatic logic [11:0] addr    [5] = '{12'h000, 12'h014, 12'h014, 12'h014, 12'h014};
      automatic bit          is_write[5] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
      automatic logic [31:0] wdata   [5] = '{32'h0, 32'h1, 32'h0, 32'h7, 32'h0};
      automatic logic [ 3:0] strb    [5] = '{4'hF, 4'h1, 4'hF, 4'hF, 4'hF};
      @(negedge clk);
      for (int k = 0; k < 5; k++) begin
        apb_setup(is_write[k], addr[k], wdata[k], strb[k]);
        @(negedge clk);
        penable = 1'b1;
        apb_access(got[k], slverr[k]);
        waits[k] = apb_waits;
      end
      psel    = 1'b0;
      penable = 1'b0;
      check(!slverr[0] && got[0] == 32'h434D_4210, "back-to-back ID read");
      check(slverr[1] && got[1] == 0, $sformatf(
            "back-to-back PSTRB 0x1 write returns 0x%08x", got[1]));
      check(!slverr[2] && got[2] == 32'h3, "back-to-back read after the refused write");
      check(!slverr[3] && got[3] == 0, "back-to-back write");
      check(!slverr[4] && got[4] == (32'h7 & 32'((64'd1 << N) - 1)), $sformatf(
            "back-to-back read after the write 0x%08x, PSLVERR %0d", got[4], slverr[4]));
      foreach (waits[k]) begin
        // the refused strobe is answered without service
        check(waits[k] == (k == 1 ? 1 : R), $sformatf(
              "back-to-back transfer %0d, %0d wait states", k, waits[k]));
      end
    end
    end_case();

    begin_case("APB, reset in the access phase and access right after reset");
    begin
      automatic int ready_in_reset = 0;
      @(negedge clk);
      apb_setup(1'b1, 12'h014, 32'h6, 4'hF);
      rst_n = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      repeat (3) begin
        #1;
        if (pready) ready_in_reset++;
        @(negedge clk);
      end
      check(ready_in_reset == 0, "PREADY low while in reset");
      rst_n = 1'b1;
      apb_finish(value, err);
      check(!err, "transfer whose access phase opened inside the reset completes");
      check(apb_waits == R, $sformatf("%0d wait states after the reset", apb_waits));
      check(p_inst_sel == N'(6), "transfer whose access phase opened inside the reset writes");
      // access phase already open when the reset arrives, after a read
      apb_xfer(1'b0, 12'h000, '0, 4'hF, value, err);
      @(negedge clk);
      apb_setup(1'b1, 12'h014, 32'h5, 4'hF);
      @(negedge clk);
      penable = 1'b1;
      rst_n   = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      apb_finish(value, err);
      check(err && value == 0, $sformatf(
            "transfer that met the reset ends with PSLVERR, PRDATA 0x%08x", value));
      check(apb_waits == 1, $sformatf("%0d wait states after the reset", apb_waits));
      check(p_inst_sel == '1, "nothing written by the transfer that met the reset");
      // access in the first cycle after a reset ends
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      apb_setup(1'b1, 12'h014, 32'h2, 4'hF);
      @(negedge clk);
      penable = 1'b1;
      apb_finish(value, err);
      check(!err, "first access after reset completes");
      check(apb_waits == R, $sformatf("first access after reset, %0d wait states", apb_waits));
      check(p_inst_sel == N'(2), "first access after reset writes");
    end
    end_case();

    begin_case("APB setup in the last cycle of a reset, access after it");
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    apb_setup(1'b1, 12'h014, 32'h4, 4'hF);
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    apb_finish(value, err);
    check(!err && apb_waits == R, $sformatf(
          "write after core reset, err %0d, %0d wait states", err, apb_waits));
    check(p_inst_sel == N'(4), "write set up inside the core reset performed");
    @(negedge clk);
    rst_n = 1'b0;
    por_n = 1'b0;
    repeat (2) @(negedge clk);
    apb_setup(1'b0, 12'h014, '0, 4'hF);
    @(negedge clk);
    rst_n   = 1'b1;
    por_n   = 1'b1;
    penable = 1'b1;
    apb_finish(value, err);
    check(!err && apb_waits == R, $sformatf(
          "read after power-on reset, err %0d, %0d wait states", err, apb_waits));
    check(value == 32'((64'd1 << N) - 1), $sformatf("INST_SEL reset value 0x%08x", value));
    end_case();

    begin_case("APB second reset in the cycle after a PSLVERR that the first caused");
    @(negedge clk);
    apb_setup(1'b1, 12'h014, 32'h5, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apb_access(value, err);
    check(err, "transfer that met the first reset ends with PSLVERR");
    rst_n = 1'b0;
    write_across_reset(32'h3, 2, "the second reset");
    end_case();

    begin_case("APB master reset with the core drops its transfer and sets up another");
    @(negedge clk);
    apb_setup(1'b1, 12'h014, 32'h5, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    write_across_reset(32'h6, 1, "the reset");
    end_case();

    begin_case("register access in the first cycle after reset");
    @(negedge clk);
    rst_n   = 1'b0;
    t_req   = 1'b1;
    t_write = 1'b1;
    t_addr  = REG_TOGGLE_BUDGET;
    t_wdata = 32'h77;
    #1;
    check(!t_gnt, "no grant in reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    #1;
    check(t_gnt, "served in the first cycle after reset");
    t_req   = 1'b0;
    t_write = 1'b0;
    repeat (R - 1) @(negedge clk);
    #1;
    check(t_ack && !t_err, "ack R cycles after service");
    expect_read(REG_TOGGLE_BUDGET, 32'h77, "written");
    end_case();

    begin_case("owner register answered through the bus");
    expect_read(OWNER_ADDR, 32'h0, "owner idle");
    expect_write(OWNER_ADDR, 32'h0, 1'b0, "owner write without LOAD");
    expect_write(OWNER_ADDR, 32'h1, 1'b0, "LOAD accepted");
    expect_read(OWNER_ADDR, 32'h1, "owner busy");
    expect_write(OWNER_ADDR, 32'h1, 1'b1, "LOAD refused while the owner is busy");
    expect_read(REG_STATUS, 32'h0004_0001, "STATUS.fuse_busy copied");
    repeat (OWNER_BUSY_CYCLES) @(negedge clk);
    expect_read(OWNER_ADDR, 32'h0, "owner idle again");
    expect_read(REG_STATUS, 32'h1, "STATUS.fuse_busy cleared");
    end_case();

    begin_case("LOAD and START from the two hosts in consecutive slots");
    begin
      automatic bit t_error;
      automatic bit a_error;
      automatic bit tap_first;
      automatic int loads = owner_loads;
      // APB served last, so the TAP LOAD goes first and the START must see it.
      apb_port_xfer(1'b0, REG_ID, '0, value, err);
      start_seen = 0;
      both_xfer(OWNER_ADDR, 32'h1, REG_CTRL, 32'h1, t_error, a_error, tap_first);
      check(tap_first, "TAP LOAD served first");
      check(!t_error && owner_loads == loads + 1, "LOAD accepted");
      check(a_error, "START refused while the LOAD keeps the owner busy");
      check(start_seen == 0, "no start pulse");
      expect_read(REG_STATUS, 32'h0004_0001, "idle with the owner busy");
      repeat (OWNER_BUSY_CYCLES) @(negedge clk);
      // TAP served last, so the APB START goes first and the LOAD must see it.
      loads = owner_loads;
      both_xfer(OWNER_ADDR, 32'h1, REG_CTRL, 32'h1, t_error, a_error, tap_first);
      check(!tap_first, "APB START served first");
      check(!a_error && start_seen == 1, "START accepted");
      check(t_error && owner_loads == loads, "LOAD refused while the run is busy");
      seq_busy = 1'b1;
      finish_run(ERR_NONE, 1'b0);
      expect_read(REG_STATUS, 32'h5, "run ended");
    end
    end_case();

    begin_case("FAIL_COUNT read returns the count of cycle s + 1 + FABRIC_LAT");
    @(negedge clk);
    bump = 1'b1;
    repeat (3) begin
      rd(REG_FAIL_COUNT + 10'd1, value, err);
      check(!err && count_seen.exists(last_served + 1 + F
            ) && value == 32'(count_seen[last_served+1+F]), $sformatf(
            "FAIL_COUNT[1] read 0x%08x served in %0d, count 0x%08x in cycle %0d",
            value,
            last_served,
            count_seen[last_served+1+F],
            last_served + 1 + F
            ));
    end
    @(negedge clk);
    bump = 1'b0;
    end_case();

    begin_case("START clears every FAIL_COUNT, ABORT right after it");
    begin
      automatic int clears = 0;
      automatic int starts = 0;
      automatic int clear_cycle = -1;
      automatic int start_cycle = -2;
      for (int i = 0; i < N; i++) load_value[i] = FAIL_CNT_W'(16'h0100 + i);
      @(negedge clk);
      load_counts = 1'b1;
      @(negedge clk);
      load_counts = 1'b0;
      expect_read(REG_FAIL_COUNT + 10'(N - 1), 32'h0100 + 32'(N - 1), "count before START");
      fork
        begin
          repeat (4 * R) begin
            @(negedge clk);
            #1;
            if (cnt_req.clear) begin
              clears++;
              clear_cycle = cycle;
            end
            if (start) begin
              starts++;
              start_cycle = cycle;
            end
          end
        end
        begin
          wr(REG_CTRL, 32'h1, err);
          check(!err, "START accepted");
        end
        begin
          // raised while the START is in flight, so served right after it
          @(negedge clk);
          @(negedge clk);
          a_req   = 1'b1;
          a_write = 1'b1;
          a_addr  = REG_CTRL;
          a_wdata = 32'h2;
          #1;
          while (!a_gnt) begin
            @(negedge clk);
            #1;
          end
          a_req   = 1'b0;
          a_write = 1'b0;
          check(cycle - 1 == last_served + R, "ABORT served R cycles after the START");
        end
      join
      check(clears == 1 && starts == 1 && clear_cycle == start_cycle, $sformatf(
            "%0d clears in cycle %0d, %0d start pulses in cycle %0d",
            clears,
            clear_cycle,
            starts,
            start_cycle
            ));
      check(start_cycle == last_served + 3, "START accepted in s + 3");
      check(abort_seen > 0, "ABORT accepted");
      seq_busy = 1'b1;
      finish_run(ERR_NONE, 1'b1);
      expect_read(REG_STATUS, 32'h25, "done and aborted");
      for (int i = 0; i < N; i++) begin
        expect_read(REG_FAIL_COUNT + 10'(i), 32'h0, "FAIL_COUNT after the aborted run");
      end
      expect_read(REG_INST_FAIL, 32'h0, "INST_FAIL after the aborted run");
    end
    end_case();

    begin_case("START_ERR and the order of transparent START refusals");
    expect_read(REG_START_ERR, 32'h0, "START_ERR idle");
    if (cmb_cfg_pkg::HAS_TRANSPARENT) begin
      // Every cause at once: the ROM run goes first, and without the ROM
      // option the START is refused before its MODE is looked at
      expect_write(REG_MODE, M_TRANSPARENT | M_ROM | M_STOP | M_RETEST, 1'b0, "MODE");
      expect_start_refused(32'h1, cmb_cfg_pkg::HAS_ROM ? ERR_T_ROM : 4'h0, "ROM, stop, retest");
      // Stop mode before retest, then retest alone
      expect_write(REG_MODE, M_TRANSPARENT | M_TRANS_MARCH | M_STOP | M_RETEST, 1'b0, "MODE");
      if (cmb_cfg_pkg::HAS_DIAG) begin
        expect_start_refused(32'h1, ERR_T_STOP, "stop and retest");
      end
      expect_write(REG_MODE, M_TRANSPARENT | M_TRANS_MARCH | M_RETEST, 1'b0, "MODE");
      if (cmb_cfg_pkg::HAS_REPAIR) begin
        expect_start_refused(32'h1, ERR_T_RETEST, "retest");
      end

      // A CTRL write with two commands and a START met by a busy unit leave
      // START_ERR as it was
      begin
        automatic
        logic [3:0]
        kept = cmb_cfg_pkg::HAS_REPAIR ? ERR_T_RETEST
                                   : cmb_cfg_pkg::HAS_DIAG ? ERR_T_STOP
                                   : cmb_cfg_pkg::HAS_ROM ? ERR_T_ROM : 4'h0;
        expect_write(REG_MODE, M_TRANSPARENT | M_TRANS_MARCH | M_STOP, 1'b0, "MODE");
        expect_start_refused(32'h3, kept, "START with ABORT");
        expect_write(OWNER_ADDR, 32'h1, 1'b0, "LOAD");
        expect_start_refused(32'h1, kept, "owner busy");
        repeat (OWNER_BUSY_CYCLES) @(negedge clk);
        rd(REG_STATUS, value, err);
        check(!value[18], "owner idle again");
      end

      // An accepted transparent START clears START_ERR. Refused writes while
      // busy leave it.
      expect_write(REG_MODE, M_TRANSPARENT | M_TRANS_MARCH, 1'b0, "MODE");
      expect_read(REG_MODE, M_TRANSPARENT | M_TRANS_MARCH, "MODE transparent March C-");
      check(mode.transparent && mode.alg == ALG_TRANS_MARCH_CM, "mode output");
      start_seen = 0;
      expect_write(REG_CTRL, 32'h1, 1'b0, "transparent START");
      @(negedge clk);
      seq_busy = 1'b1;
      check(start_seen == 1, "one start pulse");
      expect_read(REG_START_ERR, 32'h0, "START_ERR after the accepted START");
      expect_write(REG_MODE, M_TRANSPARENT | M_STOP, 1'b1, "MODE while busy");
      expect_start_refused(32'h1, 4'h0, "START while busy");
      finish_run(ERR_NONE, 1'b0);
      expect_read(REG_STATUS, 32'h5, "transparent run done");
      expect_write(REG_MODE, 32'h0, 1'b0, "MODE");
    end else begin
      // Without the option bit 17 reads 0 and the START is accepted
      expect_write(REG_MODE, M_TRANSPARENT | M_TRANS_MARCH | M_STOP | M_RETEST, 1'b0, "MODE");
      expect_read(REG_MODE,
                  M_TRANS_MARCH | (cmb_cfg_pkg::HAS_DIAG ? M_STOP : 32'h0)
                  | (cmb_cfg_pkg::HAS_REPAIR ? M_RETEST : 32'h0),
                  "MODE without bit 17");
      check(!mode.transparent, "transparent output 0");
      start_seen = 0;
      expect_write(REG_CTRL, 32'h1, 1'b0, "START");
      @(negedge clk);
      seq_busy = 1'b1;
      check(start_seen == 1, "one start pulse");
      finish_run(ERR_NONE, 1'b0);
      expect_read(REG_START_ERR, 32'h0, "START_ERR");
      expect_write(REG_MODE, 32'h0, 1'b0, "MODE");
    end
    end_case();

    begin_case("wrapper word block");
    if (cmb_cfg_pkg::HAS_TRANSPARENT) begin
      automatic int requests;
      automatic int top = N - 1;
      // Signatures and TSTATE of the first and last instance, one request
      // each with word and instance from the address
      foreach (set_lost[i]) set_lost[i] = 1'b0;
      @(negedge clk);
      set_lost[top] = 1'b1;
      @(negedge clk);
      set_lost = '0;
      for (int pick = 0; pick < 2; pick++) begin
        automatic int i = pick == 0 ? 0 : top;
        for (int w = 0; w < 16; w++) begin
          automatic logic [REG_ADDR_W-1:0] addr = REG_TRANS_BASE + 10'(16 * i + w);
          automatic bit used = (w < 5) || (w >= 8 && w < 13) || (w == 15);
          automatic
          logic [31:0]
          want = !used ? 32'h0 : (w == 15) ? 32'(i == top) : word_value(
              i, w
          );
          if (i == 1 && w == int'(LIVE_WORD)) continue;
          word_read(addr, value, err, requests);
          check(!err && value == want, $sformatf(
                "read 0x%03x: 0x%08x err %0d, expected 0x%08x", addr, value, err, want));
          check(requests == (used ? 1 : 0), $sformatf("read 0x%03x: %0d requests", addr, requests));
          if (requests == 1) begin
            check(
                word_reqs[0].word == 4'(w) && word_reqs[0].inst == INST_W'(i)
                  && !word_reqs[0].lost_clear && !word_reqs[0].clear,
                $sformatf(
                "read 0x%03x: request word %0d inst %0d", addr, word_reqs[0].word, word_reqs[0].inst
                ));
            check(word_req_cycles[0] == last_served + 1 + F,
                  "request at the wrappers in s + 1 + F");
          end
          // Signatures refuse writes, the other words take them
          wr(addr, 32'h0, err);
          check(err == (used && w != 15), $sformatf("write 0x%03x err %0d", addr, err));
        end
      end

      // A read returns the word of cycle s + 1 + FABRIC_LAT
      if (N > 1) begin
        repeat (3) begin
          rd(REG_TRANS_BASE + 10'(16 + LIVE_WORD), value, err);
          check(!err && live_seen.exists(last_served + 1 + F
                ) && value == live_seen[last_served+1+F], $sformatf(
                "live word read 0x%08x, word of cycle %0d 0x%08x",
                value,
                last_served + 1 + F,
                live_seen[last_served+1+F]
                ));
        end
      end

      // FAIL_COUNT reads carry their own word
      word_read(REG_FAIL_COUNT + 10'(top), value, err, requests);
      check(
          requests == 1 && word_reqs[0].word == WORD_FAIL_COUNT
            && word_reqs[0].inst == INST_W'(top),
          "FAIL_COUNT request word");

      // TSTATE: a 0 writes nothing, a 1 clears the bit in s + 1 + FABRIC_LAT,
      // also while a run is busy
      word_reqs.delete();
      wr(REG_TRANS_BASE + 10'(16 * top + 15), 32'hFFFF_FFFE, err);
      repeat (2) @(negedge clk);
      check(!err && word_reqs.size() == 0 && lost[top], "TSTATE write of 0");
      expect_write(REG_CTRL, 32'h1, 1'b0, "START");
      @(negedge clk);
      seq_busy = 1'b1;
      word_reqs.delete();
      word_req_cycles.delete();
      wr(REG_TRANS_BASE + 10'(16 * top + 15), 32'h1, err);
      repeat (2) @(negedge clk);
      check(!err, "TSTATE write while busy accepted");
      check(
          word_reqs.size() == 1 && word_reqs[0].lost_clear && word_reqs[0].valid
            && word_reqs[0].word == WORD_TSTATE && word_reqs[0].inst == INST_W'(top),
          "one content-lost clear for the instance");
      check(word_req_cycles.size() == 1 && word_req_cycles[0] == last_served + 1 + F,
            "clear at the wrappers in s + 1 + F");
      check(!lost[top], "content-lost bit cleared");
      expect_read(REG_TRANS_BASE + 10'(16 * top + 15), 32'h0, "TSTATE after the clear");
      finish_run(ERR_NONE, 1'b0);

      // Instances past the build read 0 and take writes without a request
      if (N < 32) begin
        for (int w = 0; w < 16; w += 5) begin
          automatic logic [REG_ADDR_W-1:0] addr = REG_TRANS_BASE + 10'(16 * N + w);
          word_read(addr, value, err, requests);
          check(!err && value == 0 && requests == 0, $sformatf(
                "read 0x%03x past the instances: 0x%08x err %0d, %0d requests",
                addr,
                value,
                err,
                requests
                ));
        end
        word_reqs.delete();
        wr(REG_TRANS_BASE + 10'(16 * N + 15), 32'h1, err);
        repeat (2) @(negedge clk);
        check(!err && word_reqs.size() == 0, "TSTATE write past the instances");
        word_read(10'h3FF, value, err, requests);
        check(!err && value == 0 && requests == 0, "read 0x3FF");
      end
    end else begin
      automatic int requests;
      for (int k = 0; k < 3; k++) begin
        automatic logic [REG_ADDR_W-1:0] addr = k == 0 ? 10'h200 : k == 1 ? 10'h20F : 10'h3FF;
        word_read(addr, value, err, requests);
        check(err && value == 0 && requests == 0, $sformatf("read 0x%03x unmapped", addr));
        word_reqs.delete();
        wr(addr, 32'h1, err);
        repeat (2) @(negedge clk);
        check(err && word_reqs.size() == 0, $sformatf("write 0x%03x unmapped", addr));
      end
    end
    end_case();

    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

  initial begin
    #600000;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

endmodule
