// Repair results, chain registers and retest hand-over.
module cmb_repair_ctrl
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers 0x060 to 0x07F
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // run state
    input logic i_run_busy,
    input logic i_fuse_busy,
    input logic i_abort,  // accepted ABORT while busy
    input logic i_pass_start,  // a pass starts, verdicts of that pass return to not run
    input logic i_retest_pass,  // with i_pass_start: the pass is the retest pass
    input logic [NUM_INST-1:0] i_inst_sel,  // selection of the run
    input logic i_pass_end,  // test pass of a retest run has drained
    output logic o_retest_go,  // capture and update done, retest pass may start
    input logic i_grp_end,  // a group or an ending run has drained
    input logic [NUM_INST-1:0] i_grp_mask,  // members of the current group
    input logic i_rom_run,
    input logic i_transparent,  // with i_pass_start: a transparent run
    input logic i_seq_aborted,  // sequencer took an ABORT
    input logic i_reg_aborted,  // STATUS.aborted
    input err_code_e i_err_code,
    output logic [NUM_INST-1:0] o_seal,  // the group of the instance ran its program to the end

    // analysis results, one per instance
    input  logic        [NUM_INST-1:0] i_ra_valid,
    input  logic        [NUM_INST-1:0] i_ra_busy,
    input  ra_verdict_e [NUM_INST-1:0] i_ra_verdict,
    output logic                       o_ra_valid,    // RA_STATUS.valid

    // chain controller
    output logic                           o_chain_capture,
    output logic                           o_chain_use_analysis,
    output logic                           o_chain_shift,
    output logic                           o_chain_replace,
    output logic                           o_chain_update,
    output logic                           o_chain_inst_write,
    output logic         [CHAIN_WORDS-1:0] o_chain_window_write,
    output logic         [ REG_DATA_W-1:0] o_chain_wdata,
    input  logic         [     INST_W-1:0] i_chain_inst,
    input  repair_word_t                   i_chain_window,
    input  logic                           i_chain_window_valid,
    input  logic                           i_chain_captured,
    input  logic                           i_chain_valid,
    input  logic                           i_chain_rotating,
    input  logic                           i_chain_busy,
    output logic                           o_chain_busy,          // CHAIN_STATUS.busy

    // PROGRAM qualification
    output logic [NUM_INST-1:0] o_prog_qualify
);

  localparam int unsigned CHAIN_CMD_W = 4;
  localparam int unsigned VERDICT_W = $bits(ra_verdict_e);
  localparam int unsigned VERDICTS_PER_REG = REG_DATA_W / VERDICT_W;
  localparam int unsigned WORD_LAST_W = REPAIR_W - (CHAIN_WORDS - 1) * REG_DATA_W;

  // REGISTER ADDRESSES
  localparam logic [REG_ADDR_W-1:0] REG_RA_STATUS = REG_RA_BASE + 10'h00;
  localparam logic [REG_ADDR_W-1:0] REG_RA_VERDICT_LO = REG_RA_BASE + 10'h01;
  localparam logic [REG_ADDR_W-1:0] REG_RA_VERDICT_HI = REG_RA_BASE + 10'h02;
  localparam logic [REG_ADDR_W-1:0] REG_RETEST_VERDICT_LO = REG_RA_BASE + 10'h03;
  localparam logic [REG_ADDR_W-1:0] REG_RETEST_VERDICT_HI = REG_RA_BASE + 10'h04;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_CTRL = REG_RA_BASE + 10'h10;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_STATUS = REG_RA_BASE + 10'h11;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_INST = REG_RA_BASE + 10'h12;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_WORD0 = REG_RA_BASE + 10'h14;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_WORD1 = REG_RA_BASE + 10'h15;
  localparam logic [REG_ADDR_W-1:0] REG_CHAIN_WORD2 = REG_RA_BASE + 10'h16;

  // RA_STATUS and CHAIN_STATUS bits
  localparam int unsigned RA_STATUS_VALID = 0;
  localparam int unsigned RA_STATUS_SEARCHING = 1;
  localparam int unsigned RA_STATUS_RETEST = 2;
  localparam int unsigned CHAIN_STATUS_BUSY = 0;
  localparam int unsigned CHAIN_STATUS_WINDOW = 1;
  localparam int unsigned CHAIN_STATUS_CAPTURED = 2;
  localparam int unsigned CHAIN_STATUS_VALID = 3;

  // PASS TRACKING
  // START is seen through the rise of the run busy flag, one cycle before
  // i_pass_start, so that a read in that cycle already sees cleared results.
  logic run_busy_q_r;
  logic run_rise;
  logic run_begin;
  logic retest_begin;

  assign run_rise = i_run_busy & !run_busy_q_r;
  assign run_begin = run_rise | (i_pass_start & !i_retest_pass);
  assign retest_begin = i_pass_start & i_retest_pass;

  // RUN CUT
  // An aborted run and errors 1 to 5 hold RA_STATUS.valid at 0 until the next
  // START, also when the analysis of a drained test pass completes later. An
  // ABORT that the register file marks after the sequencer's last cycle counts
  // as well.
  logic aborted;
  logic run_cut;

  assign aborted = i_seq_aborted || i_reg_aborted;
  assign run_cut = aborted || ((i_err_code != ERR_NONE) && (i_err_code != ERR_NO_INSTANCE));

  // VERDICTS
  ra_verdict_e [NUM_INST-1:0] test_verdict_r;
  ra_verdict_e [NUM_INST-1:0] retest_verdict_r;
  logic        [NUM_INST-1:0] sel_r;  // selection of the current pass
  logic                       rom_pass_r;  // the current pass is a ROM sweep
  logic                       trans_pass_r;  // the current pass is transparent
  logic                       retest_run_r;  // results belong to a retest pass
  logic                       valid_r;
  logic                       searching_r;
  logic                       all_in;

  // The analysis holds its result until the next pass start, so the cycles
  // of a pass start take nothing from it. A ROM run or a transparent run keeps
  // RA_STATUS.valid at 0 even with INST_SEL = 0.
  assign all_in = !rom_pass_r && !trans_pass_r && (&(i_ra_valid | ~sel_r));

  // Verdicts of a transparent run stay not run
  logic [NUM_INST-1:0] ra_taken;
  assign ra_taken = trans_pass_r ? '0 : i_ra_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_busy_q_r     <= 1'b0;
      test_verdict_r   <= {NUM_INST{RA_NOT_RUN}};
      retest_verdict_r <= {NUM_INST{RA_NOT_RUN}};
      sel_r            <= '1;
      rom_pass_r       <= 1'b0;
      trans_pass_r     <= 1'b0;
      retest_run_r     <= 1'b0;
      valid_r          <= 1'b0;
      searching_r      <= 1'b0;
    end else begin
      run_busy_q_r <= i_run_busy;

      if (i_pass_start) begin
        sel_r        <= i_inst_sel;
        rom_pass_r   <= i_rom_run;
        trans_pass_r <= i_transparent;
      end

      if (run_begin) begin
        retest_run_r <= 1'b0;
      end else if (retest_begin) begin
        retest_run_r <= 1'b1;
      end

      if (run_begin || i_pass_start) begin
        valid_r     <= 1'b0;
        searching_r <= 1'b0;
      end else begin
        valid_r     <= all_in;
        searching_r <= |i_ra_busy;
      end

      for (int unsigned i = 0; i < NUM_INST; i++) begin
        if (run_begin) begin
          test_verdict_r[i]   <= RA_NOT_RUN;
          retest_verdict_r[i] <= RA_NOT_RUN;
        end else if (retest_begin) begin
          retest_verdict_r[i] <= RA_NOT_RUN;
        end else if (ra_taken[i] && retest_run_r) begin
          retest_verdict_r[i] <= i_ra_verdict[i];
        end else if (ra_taken[i]) begin
          test_verdict_r[i] <= i_ra_verdict[i];
        end
      end
    end
  end

  // GROUP SEAL
  // The drain that ends a ROM run, a transparent run, an aborted run or a run
  // with an error seals nothing. Its group did not finish, or no group ran and the scheduler's mask
  // still names the previous run's group. The scheduler moves to the next group
  // only after the group end, so the mask in that cycle is the ending group.
  // The group end leaves a register one cycle after the drain ended, so the seal
  // is judged on the ABORT and error state of the drain's last cycle.
  logic                seal_allowed;
  logic                seal_allowed_r;
  logic [NUM_INST-1:0] seal_nxt;
  logic [NUM_INST-1:0] seal_r;

  assign seal_allowed = !rom_pass_r && !trans_pass_r && !aborted && (i_err_code == ERR_NONE);
  assign seal_nxt     = i_grp_mask & {NUM_INST{i_grp_end && seal_allowed_r}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seal_allowed_r <= 1'b0;
      seal_r         <= '0;
    end else begin
      seal_allowed_r <= seal_allowed;
      seal_r         <= seal_nxt;
    end
  end

  assign o_seal = seal_r;

  // PROGRAM QUALIFICATION
  always_comb begin
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      o_prog_qualify[i] = ((test_verdict_r[i] == RA_REPAIRABLE) ||
                           (retest_verdict_r[i] == RA_REPAIRABLE)) &&
                          (test_verdict_r[i] != RA_UNREPAIRABLE) &&
                          (retest_verdict_r[i] != RA_UNREPAIRABLE);
    end
  end

  // REQUEST REGISTER
  reg_req_t req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_r <= '0;
    else req_r <= i_reg_req;
  end

  // REGISTER DECODE
  logic                  chain_busy;  // chain controller and command register
  logic                  chain_rotating;
  logic                  req_write;
  logic [REG_ADDR_W-1:0] req_addr;
  logic [REG_DATA_W-1:0] req_wdata;
  logic                  ra_valid_view;

  assign req_write = req_r.valid & req_r.write;
  assign req_addr = req_r.addr;
  assign req_wdata = req_r.wdata;
  assign ra_valid_view = valid_r & !run_rise & !run_cut;

  // Chain commands
  // CAPTURE is taken without valid analysis and then loads the applied words.
  // UPDATE needs chain contents that a capture or a load has made valid.
  logic [CHAIN_CMD_W-1:0] chain_cmd;
  logic                   chain_cmd_write;
  logic                   chain_cmd_refused;
  logic                   chain_cmd_accept;

  assign chain_cmd = req_wdata[CHAIN_CMD_W-1:0];
  assign chain_cmd_write = req_write && (req_addr == REG_CHAIN_CTRL);
  assign chain_cmd_refused = i_run_busy || i_fuse_busy || o_chain_busy ||
                             ((chain_cmd & (chain_cmd - 1'b1)) != '0) ||
                             (chain_cmd[CHAIN_UPDATE] && !i_chain_valid);
  assign chain_cmd_accept = chain_cmd_write && !chain_cmd_refused;

  // The window and CHAIN_INST hold still while a rotation uses them. Their
  // writes leave flops and reach the chain controller one cycle after they are
  // performed.
  logic                   inst_write_r;
  logic [CHAIN_WORDS-1:0] window_write_r;
  logic [ REG_DATA_W-1:0] chain_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inst_write_r   <= 1'b0;
      window_write_r <= '0;
    end else begin
      inst_write_r      <= req_write && !chain_rotating && (req_addr == REG_CHAIN_INST);
      window_write_r[0] <= req_write && !chain_rotating && (req_addr == REG_CHAIN_WORD0);
      window_write_r[1] <= req_write && !chain_rotating && (req_addr == REG_CHAIN_WORD1);
      window_write_r[2] <= req_write && !chain_rotating && (req_addr == REG_CHAIN_WORD2);
    end
  end

  always_ff @(posedge i_clk) begin
    chain_wdata_r <= req_wdata;
  end

  assign o_chain_inst_write   = inst_write_r;
  assign o_chain_window_write = window_write_r;
  assign o_chain_wdata        = chain_wdata_r;

  // RETEST HAND-OVER
  typedef enum logic [2:0] {
    HO_IDLE,
    HO_WAIT,
    HO_CAPTURE,
    HO_UPDATE,
    HO_APPLY,
    HO_GO
  } handover_e;

  handover_e handover_r;
  logic      handover_stop;
  logic      handover_capture;
  logic      handover_update;
  logic      handover_busy;

  // The sequencer sees an accepted ABORT in the same cycle, so nothing more is
  // issued after it. A run that ends any other way drops the busy flag.
  assign handover_stop = i_abort || !i_run_busy;
  assign handover_capture = (handover_r == HO_CAPTURE) && !handover_stop;
  assign handover_update = (handover_r == HO_UPDATE) && !handover_stop;
  assign handover_busy = (handover_r == HO_CAPTURE) || (handover_r == HO_UPDATE) ||
                         (handover_r == HO_APPLY) || (handover_r == HO_GO);

  // The retest pass seeds its analysis from the applied repair, so it waits
  // until the update has reached every wrapper.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handover_r <= HO_IDLE;
    end else begin
      unique case (handover_r)
        HO_IDLE: begin
          if (i_pass_end) handover_r <= HO_WAIT;
        end
        HO_WAIT: begin
          if (handover_stop) handover_r <= HO_IDLE;
          else if (valid_r) handover_r <= HO_CAPTURE;
        end
        HO_CAPTURE: begin
          handover_r <= handover_stop ? HO_IDLE : HO_UPDATE;
        end
        HO_UPDATE: begin
          handover_r <= handover_stop ? HO_IDLE : HO_APPLY;
        end
        HO_APPLY: begin
          if (handover_stop) handover_r <= HO_IDLE;
          else if (!chain_busy) handover_r <= HO_GO;
        end
        HO_GO:   handover_r <= HO_IDLE;
        default: handover_r <= HO_IDLE;
      endcase
    end
  end

  // The go leaves a flop and stays up under an ABORT in its own cycle, which
  // the sequencer takes first.
  logic retest_go_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retest_go_r <= 1'b0;
    else retest_go_r <= (handover_r == HO_APPLY) && !handover_stop && !chain_busy;
  end

  assign o_retest_go = retest_go_r;

  // CHAIN COMMANDS
  // Commands leave a register. The chain controller's busy and rotating flags
  // do not yet count a command held here, so both are completed with it.
  logic capture_nxt;
  logic use_analysis_nxt;
  logic capture_cmd_r;
  logic use_analysis_cmd_r;
  logic shift_cmd_r;
  logic replace_cmd_r;
  logic update_cmd_r;

  assign capture_nxt = (chain_cmd_accept && chain_cmd[CHAIN_CAPTURE]) || handover_capture;
  assign use_analysis_nxt = handover_capture || ra_valid_view;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_cmd_r      <= 1'b0;
      use_analysis_cmd_r <= 1'b0;
      shift_cmd_r        <= 1'b0;
      replace_cmd_r      <= 1'b0;
      update_cmd_r       <= 1'b0;
    end else begin
      capture_cmd_r      <= capture_nxt;
      use_analysis_cmd_r <= capture_nxt && use_analysis_nxt;
      shift_cmd_r        <= chain_cmd_accept && chain_cmd[CHAIN_SHIFT];
      replace_cmd_r      <= chain_cmd_accept && chain_cmd[CHAIN_REPLACE];
      update_cmd_r       <= (chain_cmd_accept && chain_cmd[CHAIN_UPDATE]) || handover_update;
    end
  end

  assign chain_rotating = i_chain_rotating || shift_cmd_r || replace_cmd_r;
  assign chain_busy = i_chain_busy || chain_rotating || capture_cmd_r || update_cmd_r;

  assign o_chain_capture = capture_cmd_r;
  assign o_chain_use_analysis = use_analysis_cmd_r;
  assign o_chain_shift = shift_cmd_r;
  assign o_chain_replace = replace_cmd_r;
  assign o_chain_update = update_cmd_r;
  assign o_chain_busy = chain_busy || handover_busy;

  // REGISTER READ
  typedef logic [MAX_INST-1:0][VERDICT_W-1:0] verdict_regs_t;

  verdict_regs_t                  test_view;
  verdict_regs_t                  retest_view;
  logic          [REG_DATA_W-1:0] ra_status;
  logic          [REG_DATA_W-1:0] chain_status;
  logic                           mapped;
  logic                           read_only;
  logic          [REG_DATA_W-1:0] read_value;

  // Entries past the instance count read as not run. A read in the cycle
  // after START already sees the cleared results.
  always_comb begin
    test_view   = '1;
    retest_view = '1;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      if (!run_rise) begin
        test_view[i]   = test_verdict_r[i];
        retest_view[i] = retest_verdict_r[i];
      end
    end
  end

  always_comb begin
    ra_status = '0;
    ra_status[RA_STATUS_VALID] = ra_valid_view;
    ra_status[RA_STATUS_SEARCHING] = searching_r & !run_rise;
    ra_status[RA_STATUS_RETEST] = retest_run_r & !run_rise;
  end

  always_comb begin
    chain_status = '0;
    chain_status[CHAIN_STATUS_BUSY] = o_chain_busy;
    chain_status[CHAIN_STATUS_WINDOW] = i_chain_window_valid;
    chain_status[CHAIN_STATUS_CAPTURED] = i_chain_captured;
    chain_status[CHAIN_STATUS_VALID] = i_chain_valid;
  end

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b1;
    read_value = '0;
    case (req_addr)
      REG_RA_STATUS:         read_value = ra_status;
      REG_RA_VERDICT_LO:     read_value = test_view[0+:VERDICTS_PER_REG];
      REG_RA_VERDICT_HI:     read_value = test_view[VERDICTS_PER_REG+:VERDICTS_PER_REG];
      REG_RETEST_VERDICT_LO: read_value = retest_view[0+:VERDICTS_PER_REG];
      REG_RETEST_VERDICT_HI: read_value = retest_view[VERDICTS_PER_REG+:VERDICTS_PER_REG];
      REG_CHAIN_CTRL:        read_only = 1'b0;
      REG_CHAIN_STATUS:      read_value = chain_status;
      REG_CHAIN_INST: begin
        read_value = REG_DATA_W'(i_chain_inst);
        read_only  = 1'b0;
      end
      REG_CHAIN_WORD0: begin
        read_value = i_chain_window[0+:REG_DATA_W];
        read_only  = 1'b0;
      end
      REG_CHAIN_WORD1: begin
        read_value = i_chain_window[REG_DATA_W+:REG_DATA_W];
        read_only  = 1'b0;
      end
      REG_CHAIN_WORD2: begin
        read_value = REG_DATA_W'(i_chain_window[REPAIR_W-1-:WORD_LAST_W]);
        read_only  = 1'b0;
      end
      default:               mapped = 1'b0;
    endcase
  end

  // RESPONSE REGISTER
  reg_rsp_t rsp_nxt;
  reg_rsp_t rsp_r;

  always_comb begin
    rsp_nxt = REG_RSP_NONE;
    if (req_r.valid && mapped) begin
      rsp_nxt.hit = 1'b1;
      rsp_nxt.rdata = read_value;
      rsp_nxt.err = req_r.write && (read_only ||
                    ((req_addr == REG_CHAIN_CTRL) && chain_cmd_refused) ||
                    ((req_addr != REG_CHAIN_CTRL) && chain_rotating));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_r <= REG_RSP_NONE;
    else rsp_r <= rsp_nxt;
  end

  assign o_reg_rsp  = rsp_r;

  assign o_ra_valid = ra_valid_view;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned HANDOVER_LIMIT = 8;
  localparam int unsigned CAPTURE_LAT = CHAIN_LAT + 1;  // command register and fan-out tree

  logic                          run_cut_q_r;
  logic        [   NUM_INST-1:0] cut_open_r;
  ra_verdict_e [   NUM_INST-1:0] latest_verdict;
  logic        [   NUM_INST-1:0] rule_merged;
  logic        [   NUM_INST-1:0] local_merged;
  logic        [   NUM_INST-1:0] landed_merged;
  logic        [CAPTURE_LAT-1:0] capture_q_r;
  logic        [CAPTURE_LAT-1:0] analysis_q_r;
  logic        [   NUM_INST-1:0] chosen_q_r      [CAPTURE_LAT];
  int unsigned                   handover_cycles;

  // The outcome of a capture by the verdicts that the registers show, against
  // the one that every segment decides from its own analysis.
  always_comb begin
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      latest_verdict[i] = retest_run_r ? retest_verdict_r[i] : test_verdict_r[i];
      rule_merged[i] = use_analysis_nxt &&
                       ((latest_verdict[i] == RA_CLEAN) || (latest_verdict[i] == RA_REPAIRABLE));
      local_merged[i] = use_analysis_nxt && i_ra_valid[i] &&
                        ((i_ra_verdict[i] == RA_CLEAN) || (i_ra_verdict[i] == RA_REPAIRABLE));
      landed_merged[i] = analysis_q_r[CAPTURE_LAT-1] && i_ra_valid[i] &&
                         ((i_ra_verdict[i] == RA_CLEAN) || (i_ra_verdict[i] == RA_REPAIRABLE));
    end
  end

  // Capture on its way to the segments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_q_r  <= '0;
      analysis_q_r <= '0;
    end else begin
      capture_q_r  <= {capture_q_r[CAPTURE_LAT-2:0], capture_nxt};
      analysis_q_r <= {analysis_q_r[CAPTURE_LAT-2:0], capture_nxt && use_analysis_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    chosen_q_r[0] <= local_merged;
    for (int unsigned k = 1; k < CAPTURE_LAT; k++) chosen_q_r[k] <= chosen_q_r[k-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !handover_busy) handover_cycles <= 0;
    else handover_cycles <= handover_cycles + 1;
  end

  // Selected instances without a seal when the run was cut must never show a
  // verdict of that pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_cut_q_r <= 1'b0;
    else run_cut_q_r <= run_cut;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || run_begin || i_pass_start) cut_open_r <= '0;
    else if (run_cut && !run_cut_q_r)
      cut_open_r <= sel_r & ~(i_ra_busy | i_ra_valid | o_seal | seal_nxt);
  end

  a_command_outside_handover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_cmd_accept |-> !handover_busy)
  else $error("chain command during the retest hand-over");

  a_capture_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture_nxt |-> (local_merged == rule_merged))
  else $error("segments would capture other words than the verdicts name");

  // A capture taken while RA_STATUS.valid reads 0 carries use_analysis low, so
  // an analysis may still finish on its way without changing what is taken.
  // The checks are that the analysis is chosen only once every selected
  // instance has its result, and that each segment lands on the choice made
  // at acceptance.
  a_capture_one_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (capture_nxt && use_analysis_nxt) |-> ((sel_r & ~i_ra_valid) == '0))
  else $error("capture chose the analysis before every selected instance finished");

  a_capture_lands_as_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture_q_r[CAPTURE_LAT-1] |-> (landed_merged == chosen_q_r[CAPTURE_LAT-1]))
  else $error("segments took other words than were chosen when the capture was accepted");

  a_retest_go_after_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retest_go |-> ($past(
      handover_r == HO_APPLY
  ) && $past(
      !chain_busy
  )))
  else $error("retest started before the update reached the wrappers");

  a_retest_go_in_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retest_go == (handover_r == HO_GO))
  else $error("retest go outside the go step");

  a_pass_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_end |-> handover_r == HO_IDLE)
  else $error("pass end during a hand-over");

  a_handover_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handover_cycles <= HANDOVER_LIMIT)
  else $error("retest hand-over too long");

  a_err_only_on_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.err |-> o_reg_rsp.hit)
  else $error("error answered for an address of another block");

  a_response_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rsp.hit |-> $past(
      i_reg_req.valid, 2
  ))
  else $error("response without a request two cycles earlier");

  a_no_command_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_cmd_accept |-> !i_run_busy)
  else $error("chain command accepted during a run");

  a_cut_run_not_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_cut |-> !o_ra_valid)
  else $error("RA_STATUS.valid set after an aborted or failed run");

  a_cut_pass_no_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ra_valid & cut_open_r) == '0)
  else $error("verdict of a pass cut by ABORT or an error");

  a_no_seal_at_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_seal != '0) |-> !$past(run_cut, 2))
  else $error("group sealed in an aborted or failed run");

  a_seal_in_selection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_seal & ~sel_r) == '0)
  else $error("seal of an instance outside the selection");

  a_rom_pass_not_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rom_pass_r |-> (i_ra_valid == '0) && !valid_r)
  else $error("analysis result in a ROM run");

  a_transparent_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trans_pass_r |-> (o_seal == '0) && !valid_r && !o_ra_valid
      && (test_verdict_r == {NUM_INST{RA_NOT_RUN}}) && (retest_verdict_r == {NUM_INST{RA_NOT_RUN}}))
  else $error("seal, analysis result or verdict in a transparent run");

  for (genvar i = 0; i < NUM_INST; i++) begin : g_inst_checks
    a_valid_in_selection :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_ra_valid[i]) |-> sel_r[i])
    else $error("analysis result of an instance outside the selection");

    a_valid_has_verdict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ra_valid[i] |-> i_ra_verdict[i] != RA_NOT_RUN)
    else $error("analysis valid without a verdict");
  end
`endif

endmodule
