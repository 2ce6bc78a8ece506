// Control and status registers, shared by the TAP bridge and the APB slave.
module cmb_regfile
  import cmb_pkg::*;
#(
    parameter bit HAS_REPAIR = cmb_cfg_pkg::HAS_REPAIR,
    parameter bit HAS_DIAG = cmb_cfg_pkg::HAS_DIAG,
    parameter bit HAS_ROM = cmb_cfg_pkg::HAS_ROM,
    parameter bit HAS_APB = cmb_cfg_pkg::HAS_APB,
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST,
    localparam int unsigned BYTE_MASK_W = DATA_W_MAX / 8,
    localparam int unsigned STACK_DEPTH_W = $clog2(LOOP_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // TAP master
    input  logic                  i_tap_req,
    input  logic                  i_tap_write,
    input  logic [REG_ADDR_W-1:0] i_tap_addr,
    input  logic [REG_DATA_W-1:0] i_tap_wdata,
    output logic                  o_tap_gnt,
    output logic                  o_tap_ack,
    output logic [REG_DATA_W-1:0] o_tap_rdata,
    output logic                  o_tap_err,

    // APB master
    input  logic                  i_apb_req,
    input  logic                  i_apb_write,
    input  logic [REG_ADDR_W-1:0] i_apb_addr,
    input  logic [REG_DATA_W-1:0] i_apb_wdata,
    output logic                  o_apb_gnt,
    output logic                  o_apb_ack,
    output logic [REG_DATA_W-1:0] o_apb_rdata,
    output logic                  o_apb_err,

    // Sequencer control
    output logic                        o_start,
    output logic                        o_abort,
    output logic                        o_resume,
    output mode_reg_t                   o_mode,
    output logic      [     STEP_W-1:0] o_step_budget,
    output logic                        o_ucode_we,
    output logic      [       PC_W-1:0] o_ucode_addr,
    output logic      [    INSTR_W-1:0] o_ucode_wdata,
    output logic      [BYTE_MASK_W-1:0] o_byte_mask,

    // Scheduler control
    output logic [NUM_INST-1:0] o_inst_sel,
    output logic [BUDGET_W-1:0] o_toggle_budget,

    // Sequencer status
    input logic                          i_busy,
    input logic                          i_done_pulse,
    input err_code_e                     i_err_code,
    input logic                          i_aborted,
    input logic      [         PC_W-1:0] i_pc,
    input logic      [STACK_DEPTH_W-1:0] i_stack_depth,
    input logic      [       STEP_W-1:0] i_steps,

    // Scheduler, fabric and wrapper status
    input logic [NUM_INST-1:0]                 i_group,
    input logic [NUM_INST-1:0]                 i_overweight,
    input logic [NUM_INST-1:0]                 i_fail_vec,
    input logic [NUM_INST-1:0][FAIL_CNT_W-1:0] i_fail_count,
    input logic                                i_repair_valid,
    input logic                                i_pass_start,    // START or the retest pass
    input logic                                i_stopped_diag,  // fail capture stopped
    input logic                                i_ra_valid,
    input logic                                i_fuse_busy,
    input logic                                i_chain_busy,
    input logic                                i_fuse_irq,
    input logic                                i_rom_mismatch,  // valid with i_done_pulse

    // Option register blocks
    output reg_req_t o_reg_req,
    input  reg_rsp_t i_diag_rsp,
    input  reg_rsp_t i_repair_rsp,
    input  reg_rsp_t i_fuse_rsp,
    input  reg_rsp_t i_rom_rsp,

    output logic        o_irq,
    output status_reg_t o_status
);

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h434D_4210;
  localparam int unsigned IRQ_W = 4;
  localparam int unsigned UCODE_HI_W = INSTR_W - REG_DATA_W;

  localparam logic [REG_DATA_W-1:0] BUILD_VALUE = {
    12'd0,
    HAS_APB,
    HAS_ROM,
    HAS_DIAG,
    HAS_REPAIR,
    5'd0,
    3'(cmb_cfg_pkg::NUM_ROM),
    2'd0,
    6'(NUM_INST)
  };

  // ARBITRATION
  logic                  last_tap_r;
  logic                  tap_wins;
  logic                  apb_wins;
  logic                  acc_valid;
  logic                  acc_write;
  logic [REG_ADDR_W-1:0] acc_addr;
  logic [REG_DATA_W-1:0] acc_wdata;

  // Neither master is granted while the core is in reset.
  assign tap_wins  = i_rst_n & i_tap_req & (!i_apb_req | !last_tap_r);
  assign apb_wins  = i_rst_n & i_apb_req & !tap_wins;
  assign o_tap_gnt = tap_wins;
  assign o_apb_gnt = apb_wins;

  assign acc_valid = tap_wins | apb_wins;
  assign acc_write = tap_wins ? i_tap_write : i_apb_write;
  assign acc_addr  = tap_wins ? i_tap_addr : i_apb_addr;
  assign acc_wdata = tap_wins ? i_tap_wdata : i_apb_wdata;

  // REGISTERS
  mode_reg_t                                     mode_r;
  logic        [   NUM_INST-1:0]                 inst_sel_r;
  logic        [   BUDGET_W-1:0]                 budget_r;
  logic        [     STEP_W-1:0]                 step_budget_r;
  logic        [       PC_W-1:0]                 ucode_addr_r;
  logic        [ REG_DATA_W-1:0]                 ucode_lo_r;
  logic        [ UCODE_HI_W-1:0]                 ucode_hi_r;
  logic        [       PC_W-1:0]                 ucode_waddr_r;
  logic                                          ucode_we_r;
  logic        [      IRQ_W-1:0]                 irq_en_r;
  logic        [      IRQ_W-1:0]                 irq_status_r;
  logic                                          irq_r;
  logic        [BYTE_MASK_W-1:0]                 byte_mask_r;
  logic                                          start_r;
  logic                                          abort_r;
  logic                                          resume_r;

  // Run status
  logic                                          busy_r;
  logic                                          done_r;
  logic                                          fail_r;
  logic                                          error_r;
  logic                                          aborted_r;
  err_code_e                                     err_code_r;
  logic        [ REG_DATA_W-1:0]                 run_cycles_r;
  logic        [   NUM_INST-1:0]                 inst_fail_r;
  logic        [   NUM_INST-1:0]                 group_r;
  logic                                          stopped_q_r;

  // Response
  logic                                          tap_ack_r;
  logic                                          apb_ack_r;
  logic                                          err_r;
  logic        [ REG_DATA_W-1:0]                 rdata_r;

  logic                                          run_busy;
  status_reg_t                                   status;
  logic        [   MAX_INST-1:0][FAIL_CNT_W-1:0] fail_count_all;

  assign run_busy = busy_r | i_busy;

  always_comb begin
    fail_count_all = '0;
    fail_count_all[NUM_INST-1:0] = i_fail_count;
  end

  always_comb begin
    status              = '0;
    status.core_ready   = 1'b1;
    status.busy         = busy_r;
    status.done         = done_r;
    status.fail         = fail_r;
    status.error        = error_r;
    status.aborted      = aborted_r;
    status.stopped      = i_stopped_diag;
    status.err_code     = err_code_r;
    status.overweight   = |i_overweight;
    status.ra_valid     = i_ra_valid;
    status.fuse_busy    = i_fuse_busy;
    status.repair_valid = i_repair_valid;
  end

  // DECODE
  logic                  mapped;
  logic                  writable;
  logic                  run_changing;
  logic                  refused;
  logic [REG_DATA_W-1:0] read_value;
  logic                  fail_count_hit;

  // Entries past the build's instance count read 0.
  assign fail_count_hit = (acc_addr[REG_ADDR_W-1:INST_W] == REG_FAIL_COUNT[REG_ADDR_W-1:INST_W]);

  // RESUME needs a stopped run, a ROM run needs the ROM option, and START
  // waits for the chain and the fuse controller.
  logic ctrl_refused;
  assign ctrl_refused = (acc_wdata[CTRL_RESUME] & !i_stopped_diag)
                      | (acc_wdata[CTRL_START] & !HAS_ROM & (mode_r.src == SRC_ROM_TEST))
                      | (acc_wdata[CTRL_START] & (i_fuse_busy | i_chain_busy))
                      | ($countones(
      acc_wdata[CTRL_RESUME:CTRL_START]
  ) > 1);

  // Option blocks map disjoint ranges, so at most one of them hits.
  reg_rsp_t blk_rsp;
  assign blk_rsp = i_diag_rsp | i_repair_rsp | i_fuse_rsp | i_rom_rsp;

  assign o_reg_req.valid = acc_valid;
  assign o_reg_req.write = acc_write;
  assign o_reg_req.addr = acc_addr;
  assign o_reg_req.wdata = acc_wdata;

  always_comb begin
    mapped       = 1'b1;
    writable     = 1'b0;
    run_changing = 1'b0;
    refused      = 1'b0;
    read_value   = '0;
    case (acc_addr)
      REG_ID:         read_value = ID_VALUE;
      REG_BUILD:      read_value = BUILD_VALUE;
      REG_CTRL: begin
        writable     = 1'b1;
        run_changing = acc_wdata[CTRL_START];
        refused      = ctrl_refused;
      end
      REG_MODE: begin
        read_value   = mode_r;
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      REG_STATUS:     read_value = status;
      REG_INST_SEL: begin
        read_value   = REG_DATA_W'(inst_sel_r);
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      REG_TOGGLE_BUDGET: begin
        read_value   = REG_DATA_W'(budget_r);
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      REG_STEP_BUDGET: begin
        read_value   = step_budget_r;
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      REG_RUN_CYCLES: read_value = run_cycles_r;
      REG_INST_FAIL:  read_value = REG_DATA_W'(inst_fail_r);
      REG_UCODE_ADDR: begin
        read_value   = REG_DATA_W'(ucode_addr_r);
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      REG_UCODE_LO: begin
        read_value   = ucode_lo_r;
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      REG_UCODE_HI: begin
        read_value   = REG_DATA_W'(ucode_hi_r);
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      REG_IRQ_EN: begin
        read_value = REG_DATA_W'(irq_en_r);
        writable   = 1'b1;
      end
      REG_IRQ_STATUS: begin
        read_value = REG_DATA_W'(irq_status_r);
        writable   = 1'b1;
      end
      REG_GROUP:      read_value = REG_DATA_W'(group_r);
      REG_PC:         read_value = REG_DATA_W'({i_stack_depth, 2'b00, i_pc});
      REG_STEPS:      read_value = i_steps;
      REG_OVERWEIGHT: read_value = REG_DATA_W'(i_overweight);
      REG_BYTE_MASK: begin
        read_value   = REG_DATA_W'(byte_mask_r);
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      default: begin
        if (fail_count_hit) begin
          read_value = REG_DATA_W'(fail_count_all[acc_addr[INST_W-1:0]]);
        end else if (blk_rsp.hit) begin
          read_value = blk_rsp.rdata;
          writable   = 1'b1;
          refused    = blk_rsp.err;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // ACCESS OUTCOME
  logic acc_err;
  logic write_en;
  logic start_accept;
  logic abort_accept;
  logic ctrl_write;

  assign acc_err = !mapped || (acc_write && (!writable || refused || (run_changing && run_busy)));
  assign write_en = acc_valid & acc_write & !acc_err;
  assign ctrl_write = write_en && (acc_addr == REG_CTRL);
  assign start_accept = ctrl_write & acc_wdata[CTRL_START];
  assign abort_accept = ctrl_write & acc_wdata[CTRL_ABORT] & run_busy;

  // REGISTER UPDATE
  mode_reg_t                   mode_nxt;
  logic      [   NUM_INST-1:0] inst_sel_nxt;
  logic      [   BUDGET_W-1:0] budget_nxt;
  logic      [     STEP_W-1:0] step_budget_nxt;
  logic      [       PC_W-1:0] ucode_addr_nxt;
  logic      [ REG_DATA_W-1:0] ucode_lo_nxt;
  logic      [ UCODE_HI_W-1:0] ucode_hi_nxt;
  logic                        ucode_we_nxt;
  logic      [      IRQ_W-1:0] irq_en_nxt;
  logic      [BYTE_MASK_W-1:0] byte_mask_nxt;

  always_comb begin
    mode_nxt        = mode_r;
    inst_sel_nxt    = inst_sel_r;
    budget_nxt      = budget_r;
    step_budget_nxt = step_budget_r;
    ucode_addr_nxt  = ucode_addr_r;
    ucode_lo_nxt    = ucode_lo_r;
    ucode_hi_nxt    = ucode_hi_r;
    ucode_we_nxt    = 1'b0;
    irq_en_nxt      = irq_en_r;
    byte_mask_nxt   = byte_mask_r;
    if (write_en) begin
      case (acc_addr)
        REG_MODE: begin
          mode_nxt = '0;
          // Fields of options left out of the build read 0.
          mode_nxt.retest = HAS_REPAIR & acc_wdata[16];
          mode_nxt.stop_n = HAS_DIAG ? acc_wdata[15:12] : '0;
          mode_nxt.stop_en = HAS_DIAG & acc_wdata[11];
          mode_nxt.alg = builtin_alg_e'(acc_wdata[3:2]);
          mode_nxt.src = prog_src_e'(acc_wdata[1:0]);
        end
        REG_INST_SEL:      inst_sel_nxt = acc_wdata[NUM_INST-1:0];
        REG_TOGGLE_BUDGET: budget_nxt = acc_wdata[BUDGET_W-1:0];
        REG_STEP_BUDGET:   step_budget_nxt = acc_wdata;
        REG_UCODE_ADDR:    ucode_addr_nxt = acc_wdata[PC_W-1:0];
        REG_UCODE_LO:      ucode_lo_nxt = acc_wdata;
        REG_UCODE_HI: begin
          ucode_hi_nxt   = acc_wdata[UCODE_HI_W-1:0];
          ucode_we_nxt   = 1'b1;
          ucode_addr_nxt = ucode_addr_r + 1'b1;
        end
        REG_IRQ_EN:        irq_en_nxt = acc_wdata[IRQ_W-1:0];
        REG_BYTE_MASK:     byte_mask_nxt = acc_wdata[BYTE_MASK_W-1:0];
        default:           ;
      endcase
    end
  end

  // Interrupt status, a new event wins over a clear in the same cycle
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_nxt;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE] = i_done_pulse;
    irq_set[IRQ_ERROR] = i_done_pulse && (i_err_code != ERR_NONE);
    irq_set[IRQ_STOPPED] = i_stopped_diag & !stopped_q_r;
    irq_set[IRQ_FUSE] = i_fuse_irq;
    irq_clear = (write_en && (acc_addr == REG_IRQ_STATUS)) ? acc_wdata[IRQ_W-1:0] : '0;
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r        <= '0;
      inst_sel_r    <= '1;
      budget_r      <= TOGGLE_BUDGET_RESET;
      step_budget_r <= STEP_BUDGET_RESET;
      ucode_addr_r  <= '0;
      ucode_lo_r    <= '0;
      ucode_hi_r    <= '0;
      ucode_waddr_r <= '0;
      ucode_we_r    <= 1'b0;
      irq_en_r      <= '0;
      irq_status_r  <= '0;
      irq_r         <= 1'b0;
      byte_mask_r   <= '1;
      stopped_q_r   <= 1'b0;
    end else begin
      mode_r        <= mode_nxt;
      inst_sel_r    <= inst_sel_nxt;
      budget_r      <= budget_nxt;
      step_budget_r <= step_budget_nxt;
      ucode_addr_r  <= ucode_addr_nxt;
      ucode_lo_r    <= ucode_lo_nxt;
      ucode_hi_r    <= ucode_hi_nxt;
      ucode_we_r    <= ucode_we_nxt;
      if (ucode_we_nxt) begin
        ucode_waddr_r <= ucode_addr_r;
      end
      irq_en_r     <= irq_en_nxt;
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & irq_en_nxt);
      byte_mask_r  <= byte_mask_nxt;
      stopped_q_r  <= i_stopped_diag;
    end
  end

  // RUN STATUS
  // The sequencer sees an ABORT a cycle after it is accepted and no longer takes
  // it as the run ends, so an ABORT accepted in the done pulse's cycle or the one
  // before, while STATUS still reads busy, is marked here. Error 6 ignores it.
  logic late_abort;

  assign late_abort = (abort_r | abort_accept) & (i_err_code != ERR_NO_INSTANCE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      done_r       <= 1'b0;
      fail_r       <= 1'b0;
      error_r      <= 1'b0;
      aborted_r    <= 1'b0;
      err_code_r   <= ERR_NONE;
      run_cycles_r <= '0;
      inst_fail_r  <= '0;
      group_r      <= '0;
      start_r      <= 1'b0;
      abort_r      <= 1'b0;
      resume_r     <= 1'b0;
    end else begin
      start_r  <= start_accept;
      abort_r  <= abort_accept;
      resume_r <= ctrl_write & acc_wdata[CTRL_RESUME];
      if (run_busy) begin
        group_r <= i_group;
      end

      if (start_accept) begin
        busy_r       <= 1'b1;
        done_r       <= 1'b0;
        fail_r       <= 1'b0;
        error_r      <= 1'b0;
        aborted_r    <= 1'b0;
        err_code_r   <= ERR_NONE;
        run_cycles_r <= '0;
        inst_fail_r  <= '0;
      end else if (busy_r) begin
        run_cycles_r <= (run_cycles_r == '1) ? run_cycles_r : run_cycles_r + 1'b1;
        // The retest pass reports only its own fails.
        inst_fail_r  <= (i_pass_start ? '0 : inst_fail_r) | i_fail_vec;
        if (i_done_pulse) begin
          busy_r     <= 1'b0;
          done_r     <= 1'b1;
          fail_r     <= |(inst_fail_r | i_fail_vec) | i_rom_mismatch;
          error_r    <= i_err_code != ERR_NONE;
          aborted_r  <= i_aborted | late_abort;
          err_code_r <= i_err_code;
        end
      end
    end
  end

  // RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_tap_r <= 1'b0;
      tap_ack_r  <= 1'b0;
      apb_ack_r  <= 1'b0;
      err_r      <= 1'b0;
      rdata_r    <= '0;
    end else begin
      if (acc_valid) begin
        last_tap_r <= tap_wins;
        err_r      <= acc_err;
        rdata_r    <= (acc_write || acc_err) ? '0 : read_value;
      end
      tap_ack_r <= tap_wins;
      apb_ack_r <= apb_wins;
    end
  end

  // OUTPUTS
  assign o_tap_ack       = tap_ack_r;
  assign o_tap_rdata     = rdata_r;
  assign o_tap_err       = err_r;
  assign o_apb_ack       = apb_ack_r;
  assign o_apb_rdata     = rdata_r;
  assign o_apb_err       = err_r;
  assign o_start         = start_r;
  assign o_abort         = abort_r;
  assign o_resume        = resume_r;
  assign o_mode          = mode_r;
  assign o_step_budget   = step_budget_r;
  assign o_ucode_we      = ucode_we_r;
  assign o_ucode_addr    = ucode_waddr_r;
  assign o_ucode_wdata   = {ucode_hi_r, ucode_lo_r};
  assign o_byte_mask     = byte_mask_r;
  assign o_inst_sel      = inst_sel_r;
  assign o_toggle_budget = budget_r;
  assign o_irq           = irq_r;
  assign o_status        = status;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tap_gnt_req :
  assert property (@(posedge i_clk) o_tap_gnt |-> i_tap_req);
  a_apb_gnt_req :
  assert property (@(posedge i_clk) o_apb_gnt |-> i_apb_req);
  a_one_grant :
  assert property (@(posedge i_clk) !(o_tap_gnt && o_apb_gnt));
  a_tap_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_ack == $past(o_tap_gnt));
  a_apb_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_ack == $past(o_apb_gnt));
  a_tap_no_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tap_req && !o_tap_gnt) |=> (!i_tap_req || o_tap_gnt));
  a_apb_no_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_apb_req && !o_apb_gnt) |=> (!i_apb_req || o_apb_gnt));
  a_done_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_pulse |-> busy_r);
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_accept |-> !run_busy);
  a_ucode_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ucode_we |-> !run_busy);
  a_run_cycles_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_cycles_r == '1) && !start_accept |=> (run_cycles_r == '1))
  else $error("RUN_CYCLES wrapped");

  // Every ABORT accepted while STATUS reads busy ends the run aborted, unless
  // the run ends with error 6
  logic abort_in_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_accept) begin
      abort_in_run_r <= 1'b0;
    end else if (ctrl_write && acc_wdata[CTRL_ABORT] && busy_r) begin
      abort_in_run_r <= 1'b1;
    end
  end

  a_abort_while_busy_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_pulse && (abort_in_run_r || (ctrl_write && acc_wdata[CTRL_ABORT]))
      && (i_err_code != ERR_NO_INSTANCE) |=> status.aborted)
  else $error("ABORT accepted while busy, run not marked aborted");
`endif

endmodule
