// Proof wrapper of the register file arbiter and run counter: one grant, no starvation, grant order.
module cmb_regfile_fv
  import cmb_pkg::*;
#(
    parameter int unsigned STIM_W = 64
) (
    input  logic              i_clk,
    input  logic [STIM_W-1:0] i_stim,
    output logic [       3:0] o_events
);

  localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST;
  localparam int unsigned BYTE_MASK_W = DATA_W_MAX / 8;
  localparam int unsigned STACK_DEPTH_W = $clog2(LOOP_DEPTH + 1);
  localparam int unsigned IRQ_W = 4;

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets, START
  // writes and run ends. Every input sequence stays reachable for the proof.
  logic             rst_n;
  logic             tap_new;
  logic             tap_write_in;
  logic             tap_irq_en_in;
  logic [IRQ_W-1:0] tap_data_in;
  logic             tap_ctrl_in;
  logic             apb_new;
  logic             apb_write_in;
  logic             apb_irq_en_in;
  logic [IRQ_W-1:0] apb_data_in;
  logic             apb_ctrl_in;
  logic             done_pick;

  assign rst_n         = |i_stim[5:0];
  assign tap_new       = i_stim[6];
  assign tap_write_in  = i_stim[7];
  assign tap_irq_en_in = i_stim[8];
  assign tap_data_in   = i_stim[12:9];
  assign apb_new       = i_stim[13];
  assign apb_write_in  = i_stim[14];
  assign apb_irq_en_in = i_stim[15];
  assign apb_data_in   = i_stim[19:16];
  assign tap_ctrl_in   = &i_stim[21:20];
  assign apb_ctrl_in   = &i_stim[23:22];
  assign done_pick     = &i_stim[27:24];

  // MASTERS
  // Each master holds its request and command until granted, as the bridge and
  // the APB slave do. Accesses go to IRQ_EN or to its neighbor IRQ_STATUS, both
  // writable at any time, or write START to CTRL.
  logic                  tap_hold_r;
  logic                  tap_req;
  logic                  tap_write;
  logic                  tap_write_r;
  logic                  tap_irq_en;
  logic                  tap_irq_en_r;
  logic [     IRQ_W-1:0] tap_data;
  logic [     IRQ_W-1:0] tap_data_r;
  logic                  tap_ctrl;
  logic                  tap_ctrl_r;
  logic [REG_DATA_W-1:0] tap_wdata;
  logic [REG_ADDR_W-1:0] tap_addr;
  logic                  tap_gnt;
  logic                  tap_ack;
  logic [REG_DATA_W-1:0] tap_rdata;
  logic                  tap_err;
  logic                  apb_hold_r;
  logic                  apb_req;
  logic                  apb_write;
  logic                  apb_write_r;
  logic                  apb_irq_en;
  logic                  apb_irq_en_r;
  logic [     IRQ_W-1:0] apb_data;
  logic [     IRQ_W-1:0] apb_data_r;
  logic                  apb_ctrl;
  logic                  apb_ctrl_r;
  logic [REG_DATA_W-1:0] apb_wdata;
  logic [REG_ADDR_W-1:0] apb_addr;
  logic                  apb_gnt;
  logic                  apb_ack;
  logic [REG_DATA_W-1:0] apb_rdata;
  logic                  apb_err;

  assign tap_req    = tap_hold_r || tap_new;
  assign tap_write  = tap_hold_r ? tap_write_r : tap_write_in;
  assign tap_irq_en = tap_hold_r ? tap_irq_en_r : tap_irq_en_in;
  assign tap_data   = tap_hold_r ? tap_data_r : tap_data_in;
  assign tap_ctrl   = tap_hold_r ? tap_ctrl_r : tap_ctrl_in;
  assign tap_addr   = tap_ctrl ? REG_CTRL : (tap_irq_en ? REG_IRQ_EN : REG_IRQ_STATUS);
  assign tap_wdata  = tap_ctrl ? (REG_DATA_W'(1) << CTRL_START) : REG_DATA_W'(tap_data);
  assign apb_req    = apb_hold_r || apb_new;
  assign apb_write  = apb_hold_r ? apb_write_r : apb_write_in;
  assign apb_irq_en = apb_hold_r ? apb_irq_en_r : apb_irq_en_in;
  assign apb_data   = apb_hold_r ? apb_data_r : apb_data_in;
  assign apb_ctrl   = apb_hold_r ? apb_ctrl_r : apb_ctrl_in;
  assign apb_addr   = apb_ctrl ? REG_CTRL : (apb_irq_en ? REG_IRQ_EN : REG_IRQ_STATUS);
  assign apb_wdata  = apb_ctrl ? (REG_DATA_W'(1) << CTRL_START) : REG_DATA_W'(apb_data);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tap_hold_r <= 1'b0;
      apb_hold_r <= 1'b0;
    end else begin
      tap_hold_r <= tap_req && !tap_gnt;
      apb_hold_r <= apb_req && !apb_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    tap_write_r  <= tap_write;
    tap_irq_en_r <= tap_irq_en;
    tap_data_r   <= tap_data;
    tap_ctrl_r   <= tap_ctrl;
    apb_write_r  <= apb_write;
    apb_irq_en_r <= apb_irq_en;
    apb_data_r   <= apb_data;
    apb_ctrl_r   <= apb_ctrl;
  end

  // DUT
  // Option blocks and sequencer status are idle. A run ends with a done pulse
  // in any cycle after START.
  mode_reg_t                     mode;
  logic        [     STEP_W-1:0] step_budget;
  logic        [       PC_W-1:0] ucode_addr;
  logic        [    INSTR_W-1:0] ucode_wdata;
  logic        [BYTE_MASK_W-1:0] byte_mask;
  logic        [   NUM_INST-1:0] inst_sel;
  logic        [   BUDGET_W-1:0] toggle_budget;
  logic                          start;
  logic                          abort;
  logic                          resume;
  logic                          ucode_we;
  logic                          irq;
  reg_req_t                      reg_req;
  status_reg_t                   status;

  cmb_regfile u_regfile (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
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
      .o_start        (start),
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
      .i_busy         (1'b0),
      .i_done_pulse   (done_pick && status.busy),
      .i_err_code     (ERR_NONE),
      .i_aborted      (1'b0),
      .i_pc           ('0),
      .i_stack_depth  (STACK_DEPTH_W'(0)),
      .i_steps        ('0),
      .i_group        ('0),
      .i_overweight   ('0),
      .i_fail_vec     ('0),
      .i_fail_count   ('0),
      .i_repair_valid (1'b0),
      .i_pass_start   (1'b0),
      .i_stopped_diag (1'b0),
      .i_ra_valid     (1'b0),
      .i_fuse_busy    (1'b0),
      .i_chain_busy   (1'b0),
      .i_fuse_irq     (1'b0),
      .i_rom_mismatch (1'b0),
      .o_reg_req      (reg_req),
      .i_diag_rsp     (REG_RSP_NONE),
      .i_repair_rsp   (REG_RSP_NONE),
      .i_fuse_rsp     (REG_RSP_NONE),
      .i_rom_rsp      (REG_RSP_NONE),
      .o_irq          (irq),
      .o_status       (status)
  );

  // GHOST
  // IRQ_EN as the grant order writes it, the value a read granted now must
  // return in the next cycle, and the reset history of the arbiter.
  logic             past_rst_n_r;
  logic             past_tap_gnt_r;
  logic             past_apb_gnt_r;
  logic [IRQ_W-1:0] irq_en_model_r;
  logic             read_pending_r;
  logic [IRQ_W-1:0] read_expect_r;
  logic             tap_irq_write;
  logic             apb_irq_write;
  logic             irq_read;

  assign tap_irq_write = tap_gnt && tap_write && tap_irq_en && !tap_ctrl;
  assign apb_irq_write = apb_gnt && apb_write && apb_irq_en && !apb_ctrl;
  assign irq_read = (tap_gnt && !tap_write && tap_irq_en && !tap_ctrl)
                 || (apb_gnt && !apb_write && apb_irq_en && !apb_ctrl);

  always_ff @(posedge i_clk) begin
    past_rst_n_r   <= rst_n;
    past_tap_gnt_r <= tap_gnt;
    past_apb_gnt_r <= apb_gnt;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      irq_en_model_r <= '0;
      read_pending_r <= 1'b0;
      read_expect_r  <= '0;
    end else begin
      if (tap_irq_write) irq_en_model_r <= tap_data;
      if (apb_irq_write) irq_en_model_r <= apb_data;
      read_pending_r <= irq_read;
      read_expect_r  <= irq_en_model_r;
    end
  end

  // RUN_CYCLES at all ones in the cycle before. A START accepted in that
  // cycle is seen on o_start together with the cleared count.
  logic [REG_DATA_W-1:0] run_cycles;
  logic                  run_cycles_full_r;

  assign run_cycles = u_regfile.run_cycles_r;

  always_ff @(posedge i_clk) run_cycles_full_r <= rst_n && (run_cycles == '1);

  // Activity seen by the bench
  assign o_events = {
    read_pending_r && rst_n, tap_req && apb_req && rst_n, apb_gnt && apb_hold_r, tap_irq_write
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  a_one_grant_f :
  assert property (@(posedge i_clk) !(tap_gnt && apb_gnt));

  a_grant_requested_f :
  assert property (@(posedge i_clk)
    (!tap_gnt || (tap_req && rst_n)) && (!apb_gnt || (apb_req && rst_n)));

  a_work_conserving_f :
  assert property (@(posedge i_clk) !rst_n || !(tap_req || apb_req) || tap_gnt || apb_gnt);

  a_no_starve_f :
  assert property (@(posedge i_clk)
    !rst_n || !past_rst_n_r || ((!tap_hold_r || tap_gnt) && (!apb_hold_r || apb_gnt)));

  a_tap_first_f :
  assert property (@(posedge i_clk) !rst_n || past_rst_n_r || !tap_req || tap_gnt);

  a_ack_follows_grant_f :
  assert property (@(posedge i_clk)
    !rst_n || !past_rst_n_r || ((tap_ack == past_tap_gnt_r) && (apb_ack == past_apb_gnt_r)));

  a_read_after_write_f :
  assert property (@(posedge i_clk) !rst_n || !read_pending_r
    || ((tap_rdata == REG_DATA_W'(read_expect_r)) && !tap_err));

  a_one_read_port_f :
  assert property (@(posedge i_clk) (tap_rdata == apb_rdata) && (tap_err == apb_err));

  a_run_cycles_saturates_f :
  assert property (@(posedge i_clk) !rst_n || !run_cycles_full_r || start || (run_cycles == '1));

`ifdef FORMAL
  // Reset in the first step, as the bench does
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  always_comb begin
    if (init_r) assume (!rst_n);
  end
`else
  // PROPERTIES, SIMULATION FORM
  a_one_grant :
  assert property (@(posedge i_clk) !(tap_gnt && apb_gnt));

  a_tap_grant_requested :
  assert property (@(posedge i_clk) tap_gnt |-> tap_req && rst_n);

  a_apb_grant_requested :
  assert property (@(posedge i_clk) apb_gnt |-> apb_req && rst_n);

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!rst_n) tap_req || apb_req |-> tap_gnt || apb_gnt);

  a_tap_no_starve :
  assert property (@(posedge i_clk) disable iff (!rst_n) tap_req && !tap_gnt |=> tap_gnt);

  a_apb_no_starve :
  assert property (@(posedge i_clk) disable iff (!rst_n) apb_req && !apb_gnt |=> apb_gnt);

  a_tap_first :
  assert property (@(posedge i_clk) !rst_n ##1 rst_n && tap_req |-> tap_gnt);

  a_ack_follows_grant :
  assert property (@(posedge i_clk) disable iff (!rst_n) rst_n |=> tap_ack == $past(
      tap_gnt
  ) && apb_ack == $past(
      apb_gnt
  ));

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    irq_read |=> tap_rdata == REG_DATA_W'($past(
      irq_en_model_r
  )) && !tap_err);

  a_one_read_port :
  assert property (@(posedge i_clk) tap_rdata == apb_rdata && tap_err == apb_err);

  a_run_cycles_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    run_cycles == '1 |=> start || run_cycles == '1);
`endif

endmodule
