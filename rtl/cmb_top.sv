// Memory BIST and repair subsystem, top level.
module cmb_top
  import cmb_pkg::*;
#(
    parameter bit HAS_REPAIR = cmb_cfg_pkg::HAS_REPAIR,
    parameter bit HAS_DIAG = cmb_cfg_pkg::HAS_DIAG,
    parameter bit HAS_ROM = cmb_cfg_pkg::HAS_ROM,
    parameter bit HAS_APB = cmb_cfg_pkg::HAS_APB,
    parameter bit HAS_TRANSPARENT = cmb_cfg_pkg::HAS_TRANSPARENT,
    parameter logic [31:0] IDCODE = IDCODE_RESET,
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST,
    localparam int unsigned NUM_ROM = cmb_cfg_pkg::NUM_ROM
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // TAP
    input  logic i_tck,
    input  logic i_tms,
    input  logic i_tdi,
    input  logic i_trst_n,
    output logic o_tdo,
    output logic o_tdo_en,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [          11:0] i_paddr,
    input  logic [REG_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [REG_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Status
    output logic o_irq,
    output logic o_busy,
    output logic o_done,
    output logic o_fail,
    output logic o_repair_valid,

    // Fuse macro
    output logic [FUSE_ADDR_W-1:0] o_fuse_addr,
    output logic                   o_fuse_sense,
    input  logic [FUSE_WORD_W-1:0] i_fuse_rdata,
    output logic                   o_fuse_pgm,
    output logic [ FUSE_BIT_W-1:0] o_fuse_bit,

    // SRAM instances
    output logic         [NUM_INST-1:0]                 o_mem_ce,
    output logic         [NUM_INST-1:0]                 o_mem_we,
    output logic         [NUM_INST-1:0][ADDR_W_MAX-1:0] o_mem_addr,
    output logic         [NUM_INST-1:0][DATA_W_MAX-1:0] o_mem_wdata,
    output logic         [NUM_INST-1:0][DATA_W_MAX-1:0] o_mem_wmask,
    output logic         [NUM_INST-1:0]                 o_mem_ecc_bypass,
    input  logic         [NUM_INST-1:0][DATA_W_MAX-1:0] i_mem_rdata,
    output repair_word_t [NUM_INST-1:0]                 o_mem_repair,
    output logic         [NUM_INST-1:0]                 o_test_mode,

    // Functional SRAM ports
    input  logic [NUM_INST-1:0]                 i_fn_ce,
    input  logic [NUM_INST-1:0]                 i_fn_we,
    input  logic [NUM_INST-1:0][ADDR_W_MAX-1:0] i_fn_addr,
    input  logic [NUM_INST-1:0][DATA_W_MAX-1:0] i_fn_wdata,
    input  logic [NUM_INST-1:0][DATA_W_MAX-1:0] i_fn_wmask,
    output logic [NUM_INST-1:0][DATA_W_MAX-1:0] o_fn_rdata,

    // ROM instances
    output logic [NUM_ROM-1:0]                 o_rom_ce,
    output logic [NUM_ROM-1:0][ADDR_W_MAX-1:0] o_rom_addr,
    input  logic [NUM_ROM-1:0][DATA_W_MAX-1:0] i_rom_rdata,
    output logic [NUM_ROM-1:0]                 o_rom_test_mode,
    input  logic [NUM_ROM-1:0]                 i_fn_rom_ce,
    input  logic [NUM_ROM-1:0][ADDR_W_MAX-1:0] i_fn_rom_addr,
    output logic [NUM_ROM-1:0][DATA_W_MAX-1:0] o_fn_rom_rdata
);

  localparam int unsigned BYTE_MASK_W = DATA_W_MAX / 8;
  localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST);
  localparam int unsigned STACK_DEPTH_W = $clog2(LOOP_DEPTH + 1);

  // RESETS
  logic core_rst_n;
  logic por_rst_n;

  cmb_reset u_reset (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_por_n    (i_por_n),
      .o_rst_n    (core_rst_n),
      .o_por_rst_n(por_rst_n)
  );

  // REGISTER ACCESS
  logic                  tap_req;
  logic                  tap_write;
  logic [REG_ADDR_W-1:0] tap_addr;
  logic [REG_DATA_W-1:0] tap_wdata;
  logic                  tap_gnt;
  logic                  tap_ack;
  logic [REG_DATA_W-1:0] tap_rdata;
  logic                  tap_err;
  logic                  apb_req;
  logic                  apb_write;
  logic [REG_ADDR_W-1:0] apb_addr;
  logic [REG_DATA_W-1:0] apb_wdata;
  logic                  apb_gnt;
  logic                  apb_ack;
  logic [REG_DATA_W-1:0] apb_rdata;
  logic                  apb_err;

  cmb_tap_access #(
      .IDCODE(IDCODE)
  ) u_tap_access (
      .i_tck      (i_tck),
      .i_tms      (i_tms),
      .i_tdi      (i_tdi),
      .i_trst_n   (i_trst_n),
      .o_tdo      (o_tdo),
      .o_tdo_en   (o_tdo_en),
      .i_clk      (i_clk),
      .i_rst_n    (core_rst_n),
      .i_rst_pin_n(i_rst_n),
      .i_por_pin_n(i_por_n),
      .o_req      (tap_req),
      .o_req_write(tap_write),
      .o_req_addr (tap_addr),
      .o_req_wdata(tap_wdata),
      .i_gnt      (tap_gnt),
      .i_ack      (tap_ack),
      .i_ack_rdata(tap_rdata),
      .i_ack_err  (tap_err)
  );

  if (HAS_APB) begin : g_apb
    cmb_apb_slave u_apb_slave (
        .i_clk      (i_clk),
        .i_rst_n    (core_rst_n),
        .i_por_n    (por_rst_n),
        .i_psel     (i_psel),
        .i_penable  (i_penable),
        .i_pwrite   (i_pwrite),
        .i_paddr    (i_paddr),
        .i_pwdata   (i_pwdata),
        .i_pstrb    (i_pstrb),
        .i_pprot    (i_pprot),
        .o_prdata   (o_prdata),
        .o_pready   (o_pready),
        .o_pslverr  (o_pslverr),
        .o_req      (apb_req),
        .o_req_write(apb_write),
        .o_req_addr (apb_addr),
        .o_req_wdata(apb_wdata),
        .i_gnt      (apb_gnt),
        .i_ack      (apb_ack),
        .i_ack_rdata(apb_rdata),
        .i_ack_err  (apb_err)
    );
  end else begin : g_no_apb
    // Without the APB slave every transfer completes at once with an error
    assign o_prdata  = '0;
    assign o_pready  = 1'b1;
    assign o_pslverr = 1'b1;
    assign apb_req   = 1'b0;
    assign apb_write = 1'b0;
    assign apb_addr  = '0;
    assign apb_wdata = '0;

    logic unused_apb;
    assign unused_apb = ^{
      i_psel, i_penable, i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot,
      apb_gnt, apb_ack, apb_rdata, apb_err
    };
  end

  // REGISTER FILE
  logic                            grp_valid;
  logic        [     NUM_INST-1:0] grp_mask;
  logic        [      DEPTH_W-1:0] grp_depth_max;
  logic        [         AW_W-1:0] grp_aw_max;
  logic                            grp_last;
  logic                            grp_empty;
  logic                            grp_next;
  logic                            run_active;
  logic                            run_start;
  logic                            mem_start;
  slot_t                           root_slot;
  logic                            hold;
  logic        [     NUM_INST-1:0] test_mode;

  logic                            seq_start;
  logic                            seq_abort;
  logic                            seq_resume;
  mode_reg_t                       mode;
  logic        [       STEP_W-1:0] step_budget;
  logic                            ucode_we;
  logic        [         PC_W-1:0] ucode_addr;
  logic        [      INSTR_W-1:0] ucode_wdata;
  logic        [  BYTE_MASK_W-1:0] byte_mask;
  logic        [     NUM_INST-1:0] inst_sel;
  logic        [     BUDGET_W-1:0] toggle_budget;
  logic                            seq_busy;
  logic                            done_pulse;
  err_code_e                       err_code;
  logic                            aborted;
  logic                            stopped;
  logic                            pass_start;
  logic                            pass_end;
  logic                            retest_pass;
  logic                            retest_go;
  logic                            grp_end;
  logic                            rewind;
  logic                            capture_idle;
  logic                            rom_run;
  logic                            rom_sel_empty;
  logic        [      DEPTH_W-1:0] rom_len;
  logic                            rom_mismatch;
  logic                            ra_valid;
  logic                            fuse_busy;
  logic                            fuse_irq;
  logic                            chain_busy;
  reg_req_t                        reg_req;
  reg_rsp_t                        diag_rsp;
  reg_rsp_t                        repair_rsp;
  reg_rsp_t                        fuse_rsp;
  reg_rsp_t                        rom_rsp;
  logic        [         PC_W-1:0] pc;
  logic        [STACK_DEPTH_W-1:0] stack_depth;
  logic        [       STEP_W-1:0] steps;
  logic        [     NUM_INST-1:0] overweight;
  logic        [     NUM_INST-1:0] fail_vec;
  cnt_req_t                        cnt_req;
  logic        [  WRAP_WORD_W-1:0] cnt_root;
  status_reg_t                     status;

  cmb_regfile #(
      .HAS_REPAIR     (HAS_REPAIR),
      .HAS_DIAG       (HAS_DIAG),
      .HAS_ROM        (HAS_ROM),
      .HAS_APB        (HAS_APB),
      .HAS_TRANSPARENT(HAS_TRANSPARENT)
  ) u_regfile (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n),
      .i_tap_req      (tap_req),
      .i_tap_write    (tap_write),
      .i_tap_addr     (tap_addr),
      .i_tap_wdata    (tap_wdata),
      .o_tap_gnt      (tap_gnt),
      .o_tap_ack      (tap_ack),
      .o_tap_rdata    (tap_rdata),
      .o_tap_err      (tap_err),
      .i_apb_req      (apb_req),
      .i_apb_write    (apb_write),
      .i_apb_addr     (apb_addr),
      .i_apb_wdata    (apb_wdata),
      .o_apb_gnt      (apb_gnt),
      .o_apb_ack      (apb_ack),
      .o_apb_rdata    (apb_rdata),
      .o_apb_err      (apb_err),
      .o_start        (seq_start),
      .o_mem_start    (mem_start),
      .o_abort        (seq_abort),
      .o_resume       (seq_resume),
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
      .i_pc           (pc),
      .i_stack_depth  (stack_depth),
      .i_steps        (steps),
      .i_group        (grp_mask),
      .i_overweight   (overweight),
      .i_fail_vec     (fail_vec),
      .o_cnt_req      (cnt_req),
      .i_cnt          (cnt_root),
      .i_repair_valid (o_repair_valid),
      .i_pass_start   (pass_start),
      .i_stopped_diag (stopped),
      .i_ra_valid     (ra_valid),
      .i_fuse_busy    (fuse_busy),
      .i_chain_busy   (chain_busy),
      .i_fuse_irq     (fuse_irq),
      .i_rom_mismatch (rom_mismatch),
      .o_reg_req      (reg_req),
      .i_diag_rsp     (diag_rsp),
      .i_repair_rsp   (repair_rsp),
      .i_fuse_rsp     (fuse_rsp),
      .i_rom_rsp      (rom_rsp),
      .o_irq          (o_irq),
      .o_status       (status)
  );

  assign o_busy = status.busy;
  assign o_done = status.done;
  assign o_fail = status.fail;

  // SEQUENCER AND SCHEDULER
  cmb_sequencer #(
      .HAS_TRANSPARENT(HAS_TRANSPARENT)
  ) u_sequencer (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n),
      .i_start        (seq_start),
      .i_abort        (seq_abort),
      .i_mode         (mode),
      .i_retest_en    (HAS_REPAIR),
      .i_step_budget  (step_budget),
      .i_ucode_we     (ucode_we),
      .i_ucode_addr   (ucode_addr),
      .i_ucode_wdata  (ucode_wdata),
      .i_grp_valid    (grp_valid),
      .i_grp_mask     (grp_mask),
      .i_grp_depth_max(grp_depth_max),
      .i_grp_aw_max   (grp_aw_max),
      .i_grp_last     (grp_last),
      .i_grp_empty    (grp_empty),
      .o_grp_next     (grp_next),
      .o_run_active   (run_active),
      .o_run_start    (run_start),
      .o_rewind       (rewind),
      .i_capture_idle (capture_idle),
      .o_pass_start   (pass_start),
      .o_pass_end     (pass_end),
      .i_retest_go    (retest_go),
      .o_retest_pass  (retest_pass),
      .o_grp_end      (grp_end),
      .i_rom_sel_empty(rom_sel_empty),
      .i_rom_len      (rom_len),
      .o_rom_run      (rom_run),
      .o_slot         (root_slot),
      .i_hold         (hold),
      .o_busy         (seq_busy),
      .o_done_pulse   (done_pulse),
      .o_err_code     (err_code),
      .o_aborted      (aborted),
      .o_pc           (pc),
      .o_stack_depth  (stack_depth),
      .o_steps        (steps)
  );

  cmb_scheduler u_scheduler (
      .i_clk          (i_clk),
      .i_rst_n        (core_rst_n),
      .i_inst_sel     (inst_sel),
      .i_toggle_budget(toggle_budget),
      .i_run_start    (mem_start),
      .i_rewind       (rewind),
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

  // BROADCAST FABRIC
  slot_t [NUM_INST-1:0] wrap_slot;
  logic  [NUM_INST-1:0] member;
  logic  [NUM_INST-1:0] fail_flag;
  logic  [NUM_INST-1:0] hold_req;
  logic                 capture_hold;

  cmb_fabric u_fabric (
      .i_clk         (i_clk),
      .i_rst_n       (core_rst_n),
      .i_slot        (root_slot),
      .i_grp_mask    (grp_mask),
      .i_run_active  (run_active),
      .o_slot        (wrap_slot),
      .o_member      (member),
      .i_fail_flag   (fail_flag),
      .i_hold_req    (hold_req),
      .i_capture_hold(capture_hold),
      .o_fail_vec    (fail_vec),
      .o_hold        (hold)
  );

  // FAIL COUNT TREES
  cnt_req_t [NUM_INST-1:0]                  wrap_cnt_req;
  logic     [NUM_INST-1:0][WRAP_WORD_W-1:0] wrap_cnt;

  cmb_fanout_tree #(
      .WIDTH    ($bits(cnt_req_t)),
      .N        (NUM_INST),
      .BROADCAST(1'b1),
      .LEVELS   (FABRIC_LAT)
  ) u_cnt_fanout (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_data (cnt_req),
      .o_data (wrap_cnt_req)
  );

  cmb_or_tree #(
      .WIDTH (WRAP_WORD_W),
      .N     (NUM_INST),
      .LEVELS(FABRIC_LAT)
  ) u_cnt_return (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_data (wrap_cnt),
      .o_data (cnt_root)
  );

  // MEMORY WRAPPERS
  logic         [NUM_INST-1:0]                 cmp_valid;
  logic         [NUM_INST-1:0][DATA_W_MAX-1:0] cmp_bits;
  mem_addr_t    [NUM_INST-1:0]                 cmp_addr;
  tag_t         [NUM_INST-1:0]                 cmp_tag;
  bg_t          [NUM_INST-1:0]                 cmp_bg;
  logic         [NUM_INST-1:0]                 wrap_pop;
  logic         [NUM_INST-1:0]                 wrap_pop_send;
  fail_entry_t  [NUM_INST-1:0]                 wrap_rec;
  logic         [NUM_INST-1:0]                 repair_update;
  repair_word_t [NUM_INST-1:0]                 repair_segment;

  for (genvar i = 0; i < NUM_INST; i++) begin : g_wrap
    cmb_wrapper #(
        .INST_IDX       (i),
        .HAS_DIAG       (HAS_DIAG),
        .HAS_TRANSPARENT(HAS_TRANSPARENT)
    ) u_wrapper (
        .i_clk           (i_clk),
        .i_rst_n         (core_rst_n),
        .i_por_n         (por_rst_n),
        .i_slot          (wrap_slot[i]),
        .i_member        (member[i]),
        .i_test_mode     (test_mode[i]),
        .i_byte_mask     (byte_mask),
        .i_transparent   (HAS_TRANSPARENT && mode.transparent),
        .o_fail_flag     (fail_flag[i]),
        .o_hold_req      (hold_req[i]),
        .o_cmp_valid     (cmp_valid[i]),
        .o_cmp_bits      (cmp_bits[i]),
        .o_cmp_addr      (cmp_addr[i]),
        .o_cmp_tag       (cmp_tag[i]),
        .o_cmp_bg        (cmp_bg[i]),
        .i_pop           (wrap_pop[i]),
        .i_pop_send      (wrap_pop_send[i]),
        .o_rec           (wrap_rec[i]),
        .i_cnt_req       (wrap_cnt_req[i]),
        .o_cnt           (wrap_cnt[i]),
        .i_repair_update (repair_update[i]),
        .i_repair_word   (repair_segment[i]),
        .o_mem_ce        (o_mem_ce[i]),
        .o_mem_we        (o_mem_we[i]),
        .o_mem_addr      (o_mem_addr[i]),
        .o_mem_wdata     (o_mem_wdata[i]),
        .o_mem_wmask     (o_mem_wmask[i]),
        .o_mem_ecc_bypass(o_mem_ecc_bypass[i]),
        .i_mem_rdata     (i_mem_rdata[i]),
        .i_fn_ce         (i_fn_ce[i]),
        .i_fn_we         (i_fn_we[i]),
        .i_fn_addr       (i_fn_addr[i]),
        .i_fn_wdata      (i_fn_wdata[i]),
        .i_fn_wmask      (i_fn_wmask[i]),
        .o_fn_rdata      (o_fn_rdata[i]),
        .o_test_mode     (o_test_mode[i]),
        .o_repair        (o_mem_repair[i])
    );
  end

  // FAIL CAPTURE
  if (HAS_DIAG) begin : g_diag
    logic        [NUM_INST-1:0]      pop;
    logic        [NUM_INST-1:0]      pop_send;
    logic        [NUM_INST-1:0][1:0] pop_pair;
    logic        [NUM_INST-1:0][1:0] wrap_pop_pair;
    fail_entry_t                     rec;

    cmb_collector u_collector (
        .i_clk       (i_clk),
        .i_rst_n     (core_rst_n),
        .i_pass_start(pass_start),
        .i_abort     (seq_abort),
        .i_resume    (seq_resume),
        .i_mode      (mode),
        .i_fail_vec  (fail_vec),
        .i_root_slot (root_slot),
        .o_pop       (pop),
        .o_pop_send  (pop_send),
        .i_rec       (rec),
        .o_hold      (capture_hold),
        .o_idle      (capture_idle),
        .o_stopped   (stopped),
        .i_reg_req   (reg_req),
        .o_reg_rsp   (diag_rsp)
    );

    // Pop and send of one wrapper travel together down the record fan-out
    for (genvar i = 0; i < NUM_INST; i++) begin : g_pair
      assign pop_pair[i]      = {pop_send[i], pop[i]};
      assign wrap_pop[i]      = wrap_pop_pair[i][0];
      assign wrap_pop_send[i] = wrap_pop_pair[i][1];
    end

    cmb_fanout_tree #(
        .WIDTH    (2),
        .N        (NUM_INST),
        .BROADCAST(1'b0),
        .LEVELS   (FABRIC_LAT)
    ) u_pop_fanout (
        .i_clk  (i_clk),
        .i_rst_n(core_rst_n),
        .i_data (pop_pair),
        .o_data (wrap_pop_pair)
    );

    cmb_or_tree #(
        .WIDTH ($bits(fail_entry_t)),
        .N     (NUM_INST),
        .LEVELS(FABRIC_LAT)
    ) u_rec_return (
        .i_clk  (i_clk),
        .i_rst_n(core_rst_n),
        .i_data (wrap_rec),
        .o_data (rec)
    );
  end else begin : g_no_diag
    assign wrap_pop      = '0;
    assign wrap_pop_send = '0;
    assign capture_hold  = 1'b0;
    assign capture_idle  = 1'b1;
    assign stopped       = 1'b0;
    assign diag_rsp      = REG_RSP_NONE;

    logic unused_diag;
    assign unused_diag = ^{seq_resume, wrap_rec};
  end

  // REPAIR
  if (HAS_REPAIR) begin : g_repair
    logic         [   NUM_INST-1:0] ra_inst_valid;
    logic         [   NUM_INST-1:0] ra_inst_busy;
    ra_verdict_e  [   NUM_INST-1:0] ra_verdict;
    repair_word_t [   NUM_INST-1:0] ra_word;
    logic         [   NUM_INST-1:0] group_seal;
    logic         [   NUM_INST-1:0] prog_qualify;
    chain_cmd_t                     chain_root;
    chain_cmd_t   [   NUM_INST-1:0] chain_cmd;
    logic         [     NUM_INST:0] chain_serial;
    logic                           chain_capture;
    logic                           chain_use_analysis;
    logic                           chain_shift;
    logic                           chain_replace;
    logic                           chain_update;
    logic                           chain_inst_write;
    logic         [CHAIN_WORDS-1:0] chain_window_write;
    logic         [ REG_DATA_W-1:0] chain_wdata;
    logic         [     INST_W-1:0] chain_inst;
    repair_word_t                   chain_window;
    logic                           chain_window_valid;
    logic                           chain_captured;
    logic                           chain_valid;
    logic                           chain_rotating;
    logic                           chain_ctrl_busy;
    logic                           chain_applied;
    logic                           fuse_clear;
    logic                           fuse_capture;
    logic                           fuse_update;
    logic                           fuse_open;
    logic                           fuse_go;
    logic         [     INST_W-1:0] fuse_target;
    repair_word_t                   fuse_word;
    logic                           fuse_subst;
    logic                           fuse_close;
    logic                           fuse_at;
    repair_word_t                   fuse_collected;
    logic                           fuse_closed;

    // Analysis and chain segment of every instance. The serial path runs from
    // the controller down through the segments, so segment 0 leaves first.
    for (genvar i = 0; i < NUM_INST; i++) begin : g_inst
      localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[i];

      cmb_ra #(
          .SPARE_ROWS(int'(CFG.spare_rows)),
          .SPARE_COLS(int'(CFG.spare_cols)),
          .WIDTH     (int'(CFG.width)),
          .BANK_W    ($clog2(int'(CFG.banks))),
          .ROW_W     ($clog2(int'(CFG.rows)))
      ) u_ra (
          .i_clk       (i_clk),
          .i_rst_n     (core_rst_n),
          .i_pass_start(pass_start),
          .i_seed      (o_mem_repair[i]),
          .i_seal      (group_seal[i]),
          .i_cmp_valid (cmp_valid[i]),
          .i_cmp_bits  (cmp_bits[i]),
          .i_cmp_addr  (cmp_addr[i]),
          .o_busy      (ra_inst_busy[i]),
          .o_valid     (ra_inst_valid[i]),
          .o_verdict   (ra_verdict[i]),
          .o_word      (ra_word[i])
      );

      cmb_repair_seg #(
          .INST_IDX(i)
      ) u_seg (
          .i_clk       (i_clk),
          .i_rst_n     (core_rst_n),
          .i_cmd       (chain_cmd[i]),
          .i_serial    (chain_serial[i+1]),
          .o_serial    (chain_serial[i]),
          .i_ra_valid  (ra_inst_valid[i]),
          .i_ra_verdict(ra_verdict[i]),
          .i_ra_word   (ra_word[i]),
          .i_applied   (o_mem_repair[i]),
          .o_update    (repair_update[i]),
          .o_word      (repair_segment[i])
      );
    end

    cmb_chain_tree u_chain_tree (
        .i_clk  (i_clk),
        .i_rst_n(core_rst_n),
        .i_cmd  (chain_root),
        .o_cmd  (chain_cmd)
    );

    cmb_repair_ctrl u_repair_ctrl (
        .i_clk               (i_clk),
        .i_rst_n             (core_rst_n),
        .i_reg_req           (reg_req),
        .o_reg_rsp           (repair_rsp),
        .i_run_busy          (status.busy),
        .i_fuse_busy         (fuse_busy),
        .i_abort             (seq_abort),
        .i_pass_start        (pass_start),
        .i_retest_pass       (retest_pass),
        .i_inst_sel          (inst_sel),
        .i_pass_end          (pass_end),
        .o_retest_go         (retest_go),
        .i_grp_end           (grp_end),
        .i_grp_mask          (grp_mask),
        .i_rom_run           (rom_run),
        .i_transparent       (HAS_TRANSPARENT && mode.transparent),
        .i_seq_aborted       (aborted),
        .i_reg_aborted       (status.aborted),
        .i_err_code          (err_code),
        .o_seal              (group_seal),
        .i_ra_valid          (ra_inst_valid),
        .i_ra_busy           (ra_inst_busy),
        .i_ra_verdict        (ra_verdict),
        .o_ra_valid          (ra_valid),
        .o_chain_capture     (chain_capture),
        .o_chain_use_analysis(chain_use_analysis),
        .o_chain_shift       (chain_shift),
        .o_chain_replace     (chain_replace),
        .o_chain_update      (chain_update),
        .o_chain_inst_write  (chain_inst_write),
        .o_chain_window_write(chain_window_write),
        .o_chain_wdata       (chain_wdata),
        .i_chain_inst        (chain_inst),
        .i_chain_window      (chain_window),
        .i_chain_window_valid(chain_window_valid),
        .i_chain_captured    (chain_captured),
        .i_chain_valid       (chain_valid),
        .i_chain_rotating    (chain_rotating),
        .i_chain_busy        (chain_ctrl_busy),
        .o_chain_busy        (chain_busy),
        .o_prog_qualify      (prog_qualify)
    );

    cmb_chain_ctrl u_chain_ctrl (
        .i_clk         (i_clk),
        .i_rst_n       (core_rst_n),
        .i_capture     (chain_capture),
        .i_use_analysis(chain_use_analysis),
        .i_shift       (chain_shift),
        .i_replace     (chain_replace),
        .i_update      (chain_update),
        .i_inst_write  (chain_inst_write),
        .i_window_write(chain_window_write),
        .i_wdata       (chain_wdata),
        .o_chain_inst  (chain_inst),
        .o_window      (chain_window),
        .o_window_valid(chain_window_valid),
        .o_captured    (chain_captured),
        .o_valid       (chain_valid),
        .o_rotating    (chain_rotating),
        .o_busy        (chain_ctrl_busy),
        .o_applied     (chain_applied),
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
        .o_cmd         (chain_root),
        .o_serial      (chain_serial[NUM_INST]),
        .i_serial      (chain_serial[0])
    );

    cmb_fuse_ctrl u_fuse_ctrl (
        .i_clk         (i_clk),
        .i_rst_n       (core_rst_n),
        .i_por_n       (por_rst_n),
        .i_reg_req     (reg_req),
        .o_reg_rsp     (fuse_rsp),
        .i_run_busy    (status.busy),
        .i_chain_busy  (chain_busy),
        .i_ra_valid    (ra_valid),
        .i_chain_update(chain_applied),
        .o_busy        (fuse_busy),
        .o_irq         (fuse_irq),
        .o_repair_valid(o_repair_valid),
        .o_fuse_addr   (o_fuse_addr),
        .o_fuse_sense  (o_fuse_sense),
        .i_fuse_rdata  (i_fuse_rdata),
        .o_fuse_pgm    (o_fuse_pgm),
        .o_fuse_bit    (o_fuse_bit),
        .o_fuse_clear  (fuse_clear),
        .o_fuse_capture(fuse_capture),
        .o_fuse_update (fuse_update),
        .o_fuse_open   (fuse_open),
        .o_fuse_go     (fuse_go),
        .o_fuse_target (fuse_target),
        .o_fuse_word   (fuse_word),
        .o_fuse_subst  (fuse_subst),
        .i_fuse_at     (fuse_at),
        .i_fuse_word   (fuse_collected),
        .o_fuse_close  (fuse_close),
        .i_fuse_closed (fuse_closed),
        .i_prog_qualify(prog_qualify)
    );
  end else begin : g_no_repair
    assign repair_update  = '0;
    assign repair_segment = '0;
    assign retest_go      = 1'b0;
    assign ra_valid       = 1'b0;
    assign chain_busy     = 1'b0;
    assign fuse_busy      = 1'b0;
    assign fuse_irq       = 1'b0;
    assign repair_rsp     = REG_RSP_NONE;
    assign fuse_rsp       = REG_RSP_NONE;
    assign o_repair_valid = por_rst_n;
    assign o_fuse_addr    = '0;
    assign o_fuse_sense   = 1'b0;
    assign o_fuse_pgm     = 1'b0;
    assign o_fuse_bit     = '0;

    logic unused_repair;
    assign unused_repair = ^{
      cmp_valid, cmp_bits, cmp_addr, i_fuse_rdata, pass_end, retest_pass, grp_end
    };
  end

  // ROM TEST
  if (HAS_ROM) begin : g_rom
    cmb_rom_ctrl u_rom_ctrl (
        .i_clk          (i_clk),
        .i_rst_n        (core_rst_n),
        .i_reg_req      (reg_req),
        .o_reg_rsp      (rom_rsp),
        .i_run_busy     (status.busy),
        .i_rom_run      (rom_run),
        .i_run_start    (run_start),
        .i_done_pulse   (done_pulse),
        .i_slot         (root_slot),
        .o_sel_empty    (rom_sel_empty),
        .o_sweep_len    (rom_len),
        .o_mismatch     (rom_mismatch),
        .o_rom_ce       (o_rom_ce),
        .o_rom_addr     (o_rom_addr),
        .i_rom_rdata    (i_rom_rdata),
        .o_rom_test_mode(o_rom_test_mode),
        .i_fn_rom_ce    (i_fn_rom_ce),
        .i_fn_rom_addr  (i_fn_rom_addr),
        .o_fn_rom_rdata (o_fn_rom_rdata)
    );
  end else begin : g_no_rom
    assign rom_rsp         = REG_RSP_NONE;
    assign rom_sel_empty   = 1'b1;
    assign rom_len         = '0;
    assign rom_mismatch    = 1'b0;
    assign o_rom_ce        = i_fn_rom_ce;
    assign o_rom_addr      = i_fn_rom_addr;
    assign o_rom_test_mode = '0;
    assign o_fn_rom_rdata  = i_rom_rdata;

    logic unused_rom;
    assign unused_rom = ^{rom_run};
  end

  logic unused;
  assign unused = ^{cmp_tag, cmp_bg, status, reg_req, run_start, done_pulse, root_slot};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_member_in_selection :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
    (grp_valid && run_active) |-> ((grp_mask & ~inst_sel) == '0));

  // Test mode lags the run by two cycles
  logic mem_run;
  assign mem_run = status.busy && (mode.src != SRC_ROM_TEST);

  a_test_mode_in_run :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) (o_test_mode != '0) |-> $past(
      mem_run, 2
  ) && ((o_test_mode & ~$past(
      inst_sel, 2
  )) == '0))
  else $error("o_test_mode high outside a memory run or on an unselected instance");

  a_test_mode_rise :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) $rose(
      mem_run
  ) |-> ##2 (o_test_mode == inst_sel))
  else $error("o_test_mode not up two cycles after START");

  // The retest pass's clear slot goes out under an ABORT only if the first
  // cycle of the pass is not held. The drained test pass leaves no fail to hold.
  a_retest_start_free :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) pass_start && retest_pass |-> !hold)
  else $error("retest pass start held, its clear slot would be lost under an ABORT");

  if (HAS_DIAG) begin : g_pop_check
    a_one_send :
    assert property (@(posedge i_clk) disable iff (!core_rst_n) $onehot0(g_diag.pop_send))
    else $error("more than one record requested in one cycle");

    a_send_with_pop :
    assert property (@(posedge i_clk) disable iff (!core_rst_n) (g_diag.pop_send & ~g_diag.pop) == '0)
    else $error("record requested without a pop");
  end

  a_update_every_instance :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
    (repair_update == '0) || (repair_update == '1))
  else $error("repair update reached only some of the wrappers");

  // A rotation leaves every segment as it was, except the ones it substituted.
  // The segments are sampled when the first shift reaches them, after any
  // capture or clear issued ahead of the rotation.
  if (HAS_REPAIR) begin : g_rotation_check
    logic                      first_shift;
    logic                      begin_rotation;
    logic                      substitute;
    logic         [INST_W-1:0] target;
    repair_word_t              target_word;

    assign first_shift = g_repair.u_chain_ctrl.shift_now && (g_repair.u_chain_ctrl.done_r == '0);
    assign begin_rotation = g_repair.u_chain_ctrl.begin_rotation;
    assign substitute = g_repair.u_chain_ctrl.begin_target && g_repair.u_chain_ctrl.subst;
    assign target = g_repair.u_chain_ctrl.target;
    assign target_word = g_repair.u_chain_ctrl.target_word;

    for (genvar i = 0; i < NUM_INST; i++) begin : g_inst
      localparam int unsigned ROWS = int'(cmb_cfg_pkg::INST[i].spare_rows);
      localparam int unsigned COLS = int'(cmb_cfg_pkg::INST[i].spare_cols);

      repair_word_t before_r;
      repair_word_t replaced_r;
      logic         replaced_valid_r;

      always_ff @(posedge i_clk) begin
        if (first_shift) before_r <= repair_segment[i];

        if (!core_rst_n || begin_rotation) replaced_valid_r <= 1'b0;
        if (substitute && (32'(target) == i)) begin
          replaced_valid_r <= 1'b1;
          replaced_r <= repair_expand(repair_compress(target_word, ROWS, COLS), ROWS, COLS);
        end
      end

      a_rotation_returns :
      assert property (@(posedge i_clk) disable iff (!core_rst_n)
        g_repair.u_chain_ctrl.rotation_done |->
          (repair_segment[i] == (replaced_valid_r ? replaced_r : before_r)))
      else $error("rotation changed the segment of instance %0d", i);
    end
  end
`endif

endmodule
