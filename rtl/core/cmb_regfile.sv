// Control and status registers, shared by the TAP bridge and the APB slave.
module cmb_regfile
  import cmb_pkg::*;
#(
    parameter bit HAS_REPAIR = cmb_cfg_pkg::HAS_REPAIR,
    parameter bit HAS_DIAG = cmb_cfg_pkg::HAS_DIAG,
    parameter bit HAS_ROM = cmb_cfg_pkg::HAS_ROM,
    parameter bit HAS_APB = cmb_cfg_pkg::HAS_APB,
    parameter bit HAS_TRANSPARENT = cmb_cfg_pkg::HAS_TRANSPARENT,
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST,
    localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST),
    localparam int unsigned ACCESS_LAT = 3 + 2 * FABRIC_LAT,  // served to answer, R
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
    output logic                        o_mem_start,    // with o_start, for a memory run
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
    input logic                          i_busy,         // checked against STATUS.busy only
    input logic                          i_done_pulse,
    input err_code_e                     i_err_code,
    input logic                          i_aborted,
    input logic      [         PC_W-1:0] i_pc,
    input logic      [STACK_DEPTH_W-1:0] i_stack_depth,
    input logic      [       STEP_W-1:0] i_steps,

    // Scheduler, fabric and wrapper status
    input logic [NUM_INST-1:0] i_group,
    input logic [NUM_INST-1:0] i_overweight,
    input logic [NUM_INST-1:0] i_fail_vec,
    input logic                i_repair_valid,
    input logic                i_pass_start,    // START or the retest pass
    input logic                i_stopped_diag,  // fail capture stopped
    input logic                i_ra_valid,
    input logic                i_fuse_busy,
    input logic                i_chain_busy,
    input logic                i_fuse_irq,
    input logic                i_rom_mismatch,  // valid with i_done_pulse

    // FAIL_COUNT and wrapper word tree
    output cnt_req_t                   o_cnt_req,
    input  logic     [WRAP_WORD_W-1:0] i_cnt,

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
  localparam int unsigned START_ERR_W = 4;
  localparam int unsigned TRANS_SPAN_W = INST_W + WRAP_WORD_IDX_W;
  localparam int unsigned TRANS_TAG_W = REG_ADDR_W - TRANS_SPAN_W;
  localparam logic [TRANS_TAG_W-1:0] TRANS_TAG = REG_TRANS_BASE[REG_ADDR_W-1:TRANS_SPAN_W];

  // Words of an instance block that the wrappers answer
  function automatic logic word_used(input logic [WRAP_WORD_IDX_W-1:0] word);
    return (word < WORD_SIG_PRED + WRAP_WORD_IDX_W'(TSIG_LANES))
        || ((word >= WORD_SIG_TEST) && (word < WORD_SIG_TEST + WRAP_WORD_IDX_W'(TSIG_LANES)))
        || (word == WORD_TSTATE);
  endfunction

  localparam logic [REG_DATA_W-1:0] BUILD_VALUE = {
    11'd0,
    HAS_TRANSPARENT,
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
  // phase_r[k] is set k + 1 cycles after an access was served. Nothing is
  // served while an access is in flight, so the effects of a write, the busy
  // state of a run, chain or fuse command included, reach every owner before
  // the next access is judged.
  logic [ACCESS_LAT-2:0] phase_r;
  logic                  idle;
  logic                  last_tap_r;
  logic                  tap_wins;
  logic                  apb_wins;
  logic                  serve;
  logic                  srv_write;
  logic [REG_ADDR_W-1:0] srv_addr;
  logic [REG_DATA_W-1:0] srv_wdata;
  logic                  tap_owner_r;  // the access in flight came from the TAP
  logic                  tap_gnt_r;
  logic                  apb_gnt_r;

  assign idle = (phase_r == '0);

  // Neither master is served while the core is in reset.
  assign tap_wins = i_rst_n & idle & i_tap_req & (!i_apb_req | !last_tap_r);
  assign apb_wins = i_rst_n & idle & i_apb_req & !tap_wins;
  assign serve = tap_wins | apb_wins;

  assign srv_write = tap_wins ? i_tap_write : i_apb_write;
  assign srv_addr = tap_wins ? i_tap_addr : i_apb_addr;
  assign srv_wdata = tap_wins ? i_tap_wdata : i_apb_wdata;

  // REQUEST PIPELINE
  // req_r leaves for every owner in s + 1. own_req_r is the register file's
  // own copy in s + 2, the cycle in which every owner performs the access.
  reg_req_t                       req_r;
  reg_req_t                       own_req_r;
  cnt_req_t                       cnt_req_r;
  logic                           fail_count_addr;
  logic                           word_addr;
  logic     [WRAP_WORD_IDX_W-1:0] srv_word;
  logic     [         INST_W-1:0] srv_inst;
  logic                           srv_word_used;
  logic                           srv_lost_clear;

  assign fail_count_addr = (srv_addr[REG_ADDR_W-1:INST_W] == REG_FAIL_COUNT[REG_ADDR_W-1:INST_W]);

  // Wrapper words of 0x200 to 0x3FF. Unused words and instances past the
  // build send nothing, so the tree answers them with 0.
  assign srv_word = srv_addr[WRAP_WORD_IDX_W-1:0];
  assign srv_inst = srv_addr[TRANS_SPAN_W-1:WRAP_WORD_IDX_W];
  assign srv_word_used = word_used(srv_word);
  assign word_addr = HAS_TRANSPARENT && (srv_addr[REG_ADDR_W-1:TRANS_SPAN_W] == TRANS_TAG)
                   && srv_word_used && (32'(srv_inst) < NUM_INST);
  assign srv_lost_clear = srv_write && (srv_word == WORD_TSTATE) && srv_wdata[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r     <= '0;
      last_tap_r  <= 1'b0;
      tap_owner_r <= 1'b0;
      tap_gnt_r   <= 1'b0;
      apb_gnt_r   <= 1'b0;
      req_r       <= '0;
      own_req_r   <= '0;
    end else begin
      phase_r   <= {phase_r[ACCESS_LAT-3:0], serve};
      tap_gnt_r <= tap_wins;
      apb_gnt_r <= apb_wins;
      if (serve) begin
        last_tap_r  <= tap_wins;
        tap_owner_r <= tap_wins;
        req_r.write <= srv_write;
        req_r.addr  <= srv_addr;
        req_r.wdata <= srv_wdata;
      end
      req_r.valid <= serve;
      own_req_r   <= req_r;
    end
  end

  // ENTRY REGISTERS
  // State of other units that the register file judges or reads is taken
  // into a register first, so a read returns it as of cycle s + 1.
  logic                     stopped_in_r;
  logic                     fuse_busy_in_r;
  logic                     chain_busy_in_r;
  logic                     ra_valid_in_r;
  logic                     repair_valid_in_r;
  logic [     NUM_INST-1:0] overweight_in_r;
  logic [         PC_W-1:0] pc_in_r;
  logic [STACK_DEPTH_W-1:0] stack_depth_in_r;
  logic [       STEP_W-1:0] steps_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_in_r      <= 1'b0;
      fuse_busy_in_r    <= 1'b0;
      chain_busy_in_r   <= 1'b0;
      ra_valid_in_r     <= 1'b0;
      repair_valid_in_r <= 1'b0;
      overweight_in_r   <= '0;
      pc_in_r           <= '0;
      stack_depth_in_r  <= '0;
      steps_in_r        <= '0;
    end else begin
      stopped_in_r      <= i_stopped_diag;
      fuse_busy_in_r    <= i_fuse_busy;
      chain_busy_in_r   <= i_chain_busy;
      ra_valid_in_r     <= i_ra_valid;
      repair_valid_in_r <= i_repair_valid;
      overweight_in_r   <= i_overweight;
      pc_in_r           <= i_pc;
      stack_depth_in_r  <= i_stack_depth;
      steps_in_r        <= i_steps;
    end
  end

  // REGISTERS
  mode_reg_t                     mode_r;
  logic        [   NUM_INST-1:0] inst_sel_r;
  logic        [   BUDGET_W-1:0] budget_r;
  logic        [     STEP_W-1:0] step_budget_r;
  logic        [       PC_W-1:0] ucode_addr_r;
  logic        [ REG_DATA_W-1:0] ucode_lo_r;
  logic        [ UCODE_HI_W-1:0] ucode_hi_r;
  logic        [       PC_W-1:0] ucode_waddr_r;
  logic                          ucode_we_r;
  logic        [      IRQ_W-1:0] irq_en_r;
  logic        [      IRQ_W-1:0] irq_status_r;
  logic                          irq_r;
  logic        [BYTE_MASK_W-1:0] byte_mask_r;
  logic        [START_ERR_W-1:0] start_err_r;
  logic                          start_r;
  logic                          mem_start_r;
  logic                          abort_r;
  logic                          resume_r;

  // Run status
  logic                          busy_r;
  logic                          done_r;
  logic                          fail_r;
  logic                          error_r;
  logic                          aborted_r;
  err_code_e                     err_code_r;
  logic        [ REG_DATA_W-1:0] run_cycles_r;
  logic        [   NUM_INST-1:0] inst_fail_r;
  logic        [   NUM_INST-1:0] group_r;
  logic                          stopped_q_r;

  logic                          run_busy;
  status_reg_t                   status;

  assign run_busy = busy_r;

  always_comb begin
    status              = '0;
    status.core_ready   = 1'b1;
    status.busy         = busy_r;
    status.done         = done_r;
    status.fail         = fail_r;
    status.error        = error_r;
    status.aborted      = aborted_r;
    status.stopped      = stopped_in_r;
    status.err_code     = err_code_r;
    status.overweight   = |overweight_in_r;
    status.ra_valid     = ra_valid_in_r;
    status.fuse_busy    = fuse_busy_in_r;
    status.repair_valid = repair_valid_in_r;
  end

  // DECODE
  // The access in own_req_r is performed in this cycle.
  logic                       acc_valid;
  logic                       acc_write;
  logic [     REG_ADDR_W-1:0] acc_addr;
  logic [     REG_DATA_W-1:0] acc_wdata;
  logic                       mapped;
  logic                       writable;
  logic                       run_changing;
  logic                       refused;
  logic [     REG_DATA_W-1:0] read_value;
  logic                       fail_count_hit;
  logic                       word_hit;
  logic [WRAP_WORD_IDX_W-1:0] acc_word;
  logic                       acc_word_used;
  logic                       word_read_only;

  assign acc_valid = own_req_r.valid;
  assign acc_write = own_req_r.write;
  assign acc_addr = own_req_r.addr;
  assign acc_wdata = own_req_r.wdata;

  // The wrappers answer FAIL_COUNT reads, entries past the build's instance
  // count with 0.
  assign fail_count_hit = (acc_addr[REG_ADDR_W-1:INST_W] == REG_FAIL_COUNT[REG_ADDR_W-1:INST_W]);

  // Signatures are read-only at every instance. TSTATE, the unused words and
  // the blocks past the build take a write and ignore it.
  assign word_hit = HAS_TRANSPARENT && (acc_addr[REG_ADDR_W-1:TRANS_SPAN_W] == TRANS_TAG);
  assign acc_word = acc_addr[WRAP_WORD_IDX_W-1:0];
  assign acc_word_used = word_used(acc_word);
  assign word_read_only = acc_word_used && (acc_word != WORD_TSTATE);

  // RESUME needs a stopped run, a ROM run needs the ROM option, and START
  // waits for the chain and the fuse controller.
  logic ctrl_refused;
  logic start_plain_refused;
  logic start_mode_refused;
  logic [START_ERR_W-1:0] start_mode_code;

  assign start_plain_refused = run_busy | fuse_busy_in_r | chain_busy_in_r
                             | (!HAS_ROM & (mode_r.src == SRC_ROM_TEST));

  // Transparent START refusals, in order of priority
  always_comb begin
    start_mode_refused = 1'b0;
    start_mode_code    = ERR_NONE;
    if (mode_r.transparent) begin
      start_mode_refused = 1'b1;
      if (mode_r.src == SRC_ROM_TEST) begin
        start_mode_code = ERR_T_ROM;
      end else if (mode_r.stop_en) begin
        start_mode_code = ERR_T_STOP;
      end else if (mode_r.retest) begin
        start_mode_code = ERR_T_RETEST;
      end else begin
        start_mode_refused = 1'b0;
      end
    end
  end

  assign ctrl_refused = (acc_wdata[CTRL_RESUME] & !stopped_in_r)
                      | (acc_wdata[CTRL_START] & start_plain_refused)
                      | (acc_wdata[CTRL_START] & start_mode_refused)
                      | ($countones(
      acc_wdata[CTRL_RESUME:CTRL_START]
  ) > 1);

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
      REG_PC:         read_value = REG_DATA_W'({stack_depth_in_r, 2'b00, pc_in_r});
      REG_STEPS:      read_value = steps_in_r;
      REG_OVERWEIGHT: read_value = REG_DATA_W'(overweight_in_r);
      REG_BYTE_MASK: begin
        read_value   = REG_DATA_W'(byte_mask_r);
        writable     = 1'b1;
        run_changing = 1'b1;
      end
      REG_START_ERR:  read_value = REG_DATA_W'(start_err_r);
      default: begin
        if (word_hit) begin
          writable = !word_read_only;
        end else if (!fail_count_hit) begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // ACCESS OUTCOME
  // Addresses the register file does not map are left to the option blocks,
  // whose answers arrive later.
  logic acc_err;
  logic write_en;
  logic start_accept;
  logic abort_accept;
  logic ctrl_write;

  assign acc_err = acc_write && (!writable || refused || (run_changing && run_busy));
  assign write_en = acc_valid & mapped & acc_write & !acc_err;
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
          mode_nxt.transparent = HAS_TRANSPARENT & acc_wdata[17];
          mode_nxt.retest = HAS_REPAIR & acc_wdata[16];
          mode_nxt.stop_n = HAS_DIAG ? acc_wdata[15:12] : '0;
          mode_nxt.stop_en = HAS_DIAG & acc_wdata[11];
          mode_nxt.alg = builtin_alg_e'(acc_wdata[4:2]);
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
    irq_set[IRQ_STOPPED] = stopped_in_r & !stopped_q_r;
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
      stopped_q_r  <= stopped_in_r;
    end
  end

  // RUN STATUS
  // The sequencer sees an ABORT a cycle after it is accepted and no longer takes
  // it as the run ends, so an ABORT accepted in the done pulse's cycle or the one
  // before, while STATUS still reads busy, is marked here. Error 6 ignores it.
  logic late_abort;
  logic start_mode_refusal;

  assign late_abort = (abort_r | abort_accept) & (i_err_code != ERR_NO_INSTANCE);

  // Only a refusal for MODE is recorded. A START refused for a busy unit or a
  // missing ROM option, or a CTRL write with several commands, leaves it.
  assign start_mode_refusal = acc_valid && acc_write && (acc_addr == REG_CTRL)
                           && (acc_wdata[CTRL_RESUME:CTRL_START] == 3'b001)
                           && !start_plain_refused && start_mode_refused;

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
      start_err_r  <= '0;
      start_r      <= 1'b0;
      mem_start_r  <= 1'b0;
      abort_r      <= 1'b0;
      resume_r     <= 1'b0;
    end else begin
      start_r     <= start_accept;
      mem_start_r <= start_accept && (mode_r.src != SRC_ROM_TEST);
      abort_r     <= abort_accept;
      resume_r    <= ctrl_write & acc_wdata[CTRL_RESUME];
      if (run_busy) begin
        group_r <= i_group;
      end

      if (start_accept) begin
        start_err_r <= '0;
      end else if (start_mode_refusal) begin
        start_err_r <= start_mode_code;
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

  // WORD REQUEST
  // A FAIL_COUNT or wrapper word access leaves with the access in s + 1, and
  // the clear leaves with the START in the cycle it is accepted. A TSTATE
  // write is never refused, so its clear leaves before it is judged.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_req_r <= '0;
    end else begin
      cnt_req_r.valid <= serve & ((!srv_write & fail_count_addr) | (word_addr & (!srv_write | srv_lost_clear)));
      cnt_req_r.lost_clear <= serve & word_addr & srv_lost_clear;
      cnt_req_r.clear <= start_accept;
      if (serve) begin
        cnt_req_r.inst <= fail_count_addr ? srv_addr[INST_W-1:0] : srv_inst;
        cnt_req_r.word <= fail_count_addr ? WORD_FAIL_COUNT : srv_word;
      end
    end
  end

  // OWN RESULT
  logic                      own_hit_r;
  logic                      own_err_r;
  logic                      count_read_r;
  logic     [REG_DATA_W-1:0] own_rdata_r;
  reg_rsp_t                  blk_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_hit_r    <= 1'b0;
      own_err_r    <= 1'b0;
      count_read_r <= 1'b0;
      own_rdata_r  <= '0;
      blk_rsp_r    <= REG_RSP_NONE;
    end else begin
      if (acc_valid) begin
        own_hit_r    <= mapped;
        own_err_r    <= mapped & acc_err;
        count_read_r <= mapped & (fail_count_hit | word_hit) & !acc_write;
        own_rdata_r  <= (mapped && !acc_write) ? read_value : '0;
      end
      // Option blocks map disjoint ranges, so at most one of them hits.
      if (phase_r[2]) begin
        blk_rsp_r <= i_diag_rsp | i_repair_rsp | i_fuse_rsp | i_rom_rsp;
      end
    end
  end

  // RESPONSE
  // Formed in s + R - 1, when the count tree answers, and seen by the master
  // in s + R.
  logic                  answer;
  logic                  rsp_hit;
  logic                  rsp_err;
  logic [REG_DATA_W-1:0] rsp_rdata;
  logic                  tap_ack_r;
  logic                  apb_ack_r;
  logic                  err_r;
  logic [REG_DATA_W-1:0] rdata_r;

  assign answer = phase_r[ACCESS_LAT-2];
  assign rsp_hit = own_hit_r | blk_rsp_r.hit;
  assign rsp_err = !rsp_hit | own_err_r | (!own_hit_r & acc_write & blk_rsp_r.err);
  assign rsp_rdata = own_rdata_r | blk_rsp_r.rdata | (count_read_r ? REG_DATA_W'(i_cnt) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_ack_r <= 1'b0;
      apb_ack_r <= 1'b0;
      err_r     <= 1'b0;
      rdata_r   <= '0;
    end else begin
      if (answer) begin
        err_r   <= rsp_err;
        rdata_r <= (acc_write || rsp_err) ? '0 : rsp_rdata;
      end
      tap_ack_r <= answer & tap_owner_r;
      apb_ack_r <= answer & !tap_owner_r;
    end
  end

  // OUTPUTS
  assign o_tap_gnt       = tap_gnt_r;
  assign o_apb_gnt       = apb_gnt_r;
  assign o_tap_ack       = tap_ack_r;
  assign o_tap_rdata     = rdata_r;
  assign o_tap_err       = err_r;
  assign o_apb_ack       = apb_ack_r;
  assign o_apb_rdata     = rdata_r;
  assign o_apb_err       = err_r;
  assign o_reg_req       = req_r;
  assign o_cnt_req       = cnt_req_r;
  assign o_start         = start_r;
  assign o_mem_start     = mem_start_r;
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
  // Waiting cycles of each master. A request raised while the same master's
  // access is still in flight can wait for the rest of that access and one
  // access of the other master.
  int unsigned tap_wait_r;
  int unsigned apb_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_tap_req || tap_wins || o_tap_gnt) tap_wait_r <= 0;
    else tap_wait_r <= tap_wait_r + 1;
    if (!i_rst_n || !i_apb_req || apb_wins || o_apb_gnt) apb_wait_r <= 0;
    else apb_wait_r <= apb_wait_r + 1;
  end

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> $onehot0(phase_r));
  a_serve_idle :
  assert property (@(posedge i_clk) serve |-> idle);
  a_one_winner :
  assert property (@(posedge i_clk) !(tap_wins && apb_wins));
  a_tap_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_gnt == $past(tap_wins));
  a_apb_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_gnt == $past(apb_wins));
  a_tap_ack_after_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_ack |-> $past(
      tap_wins, ACCESS_LAT
  ));
  a_apb_ack_after_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_ack |-> $past(
      apb_wins, ACCESS_LAT
  ));
  a_ack_follows_serve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r[ACCESS_LAT-2] |=> (o_tap_ack || o_apb_ack));
  a_tap_no_starve :
  assert property (@(posedge i_clk) tap_wait_r <= 2 * ACCESS_LAT - 2);
  a_apb_no_starve :
  assert property (@(posedge i_clk) apb_wait_r <= 2 * ACCESS_LAT - 2);
  a_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_req.valid == $past(serve));
  a_performed_s2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_valid == phase_r[1]);
  a_count_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cnt_req.valid |-> o_reg_req.valid);
  a_seq_busy_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy |-> busy_r);
  a_done_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_pulse |-> busy_r);
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_accept |-> !run_busy);
  a_mem_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_start == (o_start && (o_mode.src != SRC_ROM_TEST)));
  a_start_clears_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start == o_cnt_req.clear);
  a_start_not_fuse_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_accept |-> !fuse_busy_in_r && !chain_busy_in_r);
  a_start_err_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> (start_err_r == '0))
  else $error("START_ERR kept over an accepted START");
  a_start_err_only_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (start_err_r != $past(
      start_err_r
  )) |-> $past(
      start_mode_refusal || start_accept
  ))
  else $error("START_ERR changed without a START");
  a_start_mode_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_accept |-> !mode_r.transparent
      || ((mode_r.src != SRC_ROM_TEST) && !mode_r.stop_en && !mode_r.retest))
  else $error("transparent START accepted with the ROM test, stop mode or retest");
  if (!HAS_TRANSPARENT) begin : g_no_transparent
    a_transparent_option :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !mode_r.transparent && (start_err_r == '0)
        && !(o_cnt_req.valid && (o_cnt_req.word != WORD_FAIL_COUNT)))
    else $error("transparent state or word request in a build without the option");
  end

  a_lost_clear_tstate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cnt_req.lost_clear |-> o_cnt_req.valid && (o_cnt_req.word == WORD_TSTATE)
      && (32'(o_cnt_req.inst) < NUM_INST))
  else $error("content-lost clear outside a TSTATE write");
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
