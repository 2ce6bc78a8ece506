// Proof wrapper of the register file access order: one access in flight, answer R cycles after service, no starvation, interlock with an owner's busy state.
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
  localparam int unsigned ACCESS_LAT = 3 + 2 * fabric_levels(NUM_INST);
  localparam int unsigned WAIT_W = 5;
  localparam logic [REG_ADDR_W-1:0] OWNER_ADDR = REG_FUSE_BASE;

  // FREE INPUTS
  // Bits are combined only to bias the random bench toward rare resets, START
  // writes and run ends. Every input sequence stays reachable for the proof.
  logic             rst_n;
  logic             tap_new;
  logic             tap_write_in;
  logic [      1:0] tap_target_in;
  logic [IRQ_W-1:0] tap_data_in;
  logic             apb_new;
  logic             apb_write_in;
  logic [      1:0] apb_target_in;
  logic [IRQ_W-1:0] apb_data_in;
  logic             done_pick;
  logic             owner_done_pick;

  assign rst_n           = |i_stim[5:0];
  assign tap_new         = i_stim[6];
  assign tap_write_in    = i_stim[7];
  assign tap_target_in   = i_stim[9:8];
  assign tap_data_in     = i_stim[13:10];
  assign apb_new         = i_stim[14];
  assign apb_write_in    = i_stim[15];
  assign apb_target_in   = i_stim[17:16];
  assign apb_data_in     = i_stim[21:18];
  assign done_pick       = &i_stim[25:22];
  assign owner_done_pick = &i_stim[29:26];

  // MASTERS
  // Each master holds its request and command until its grant, as the bridge
  // and the APB slave do, and may ask again in any later cycle. Targets are
  // IRQ_EN and IRQ_STATUS, writable at any time, CTRL (a write is START) and
  // the owner's command register (a write with bit 0 is a LOAD).
  typedef enum logic [1:0] {
    TARGET_IRQ_EN,
    TARGET_IRQ_STATUS,
    TARGET_CTRL,
    TARGET_OWNER
  } target_e;

  logic                     tap_hold_r;
  logic                     tap_req;
  logic                     tap_write;
  logic                     tap_write_r;
  target_e                  tap_target;
  target_e                  tap_target_r;
  logic    [     IRQ_W-1:0] tap_data;
  logic    [     IRQ_W-1:0] tap_data_r;
  logic    [REG_DATA_W-1:0] tap_wdata;
  logic    [REG_ADDR_W-1:0] tap_addr;
  logic                     tap_gnt;
  logic                     tap_ack;
  logic    [REG_DATA_W-1:0] tap_rdata;
  logic                     tap_err;
  logic                     apb_hold_r;
  logic                     apb_req;
  logic                     apb_write;
  logic                     apb_write_r;
  target_e                  apb_target;
  target_e                  apb_target_r;
  logic    [     IRQ_W-1:0] apb_data;
  logic    [     IRQ_W-1:0] apb_data_r;
  logic    [REG_DATA_W-1:0] apb_wdata;
  logic    [REG_ADDR_W-1:0] apb_addr;
  logic                     apb_gnt;
  logic                     apb_ack;
  logic    [REG_DATA_W-1:0] apb_rdata;
  logic                     apb_err;

  function automatic logic [REG_ADDR_W-1:0] target_addr(input target_e target);
    unique case (target)
      TARGET_IRQ_EN:     return REG_IRQ_EN;
      TARGET_IRQ_STATUS: return REG_IRQ_STATUS;
      TARGET_CTRL:       return REG_CTRL;
      default:           return OWNER_ADDR;
    endcase
  endfunction

  function automatic logic [REG_DATA_W-1:0] target_data(input target_e target,
                                                        input logic [IRQ_W-1:0] data);
    return (target == TARGET_CTRL) ? (REG_DATA_W'(1) << CTRL_START) : REG_DATA_W'(data);
  endfunction

  assign tap_req    = tap_hold_r || tap_new;
  assign tap_write  = tap_hold_r ? tap_write_r : tap_write_in;
  assign tap_target = tap_hold_r ? tap_target_r : target_e'(tap_target_in);
  assign tap_data   = tap_hold_r ? tap_data_r : tap_data_in;
  assign tap_addr   = target_addr(tap_target);
  assign tap_wdata  = target_data(tap_target, tap_data);
  assign apb_req    = apb_hold_r || apb_new;
  assign apb_write  = apb_hold_r ? apb_write_r : apb_write_in;
  assign apb_target = apb_hold_r ? apb_target_r : target_e'(apb_target_in);
  assign apb_data   = apb_hold_r ? apb_data_r : apb_data_in;
  assign apb_addr   = target_addr(apb_target);
  assign apb_wdata  = target_data(apb_target, apb_data);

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
    tap_target_r <= tap_target;
    tap_data_r   <= tap_data;
    apb_write_r  <= apb_write;
    apb_target_r <= apb_target;
    apb_data_r   <= apb_data;
  end

  // OWNER
  // One option-block register as the owner units build it: request register,
  // judged and performed in the next cycle, answer from a register. A LOAD is
  // refused while a run or an earlier LOAD is busy, and the owner then stays
  // busy until the free input ends it.
  reg_req_t reg_req;
  reg_req_t owner_req_r;
  reg_rsp_t owner_rsp_r;
  logic     owner_busy_r;
  logic     owner_load;
  logic     run_busy;

  assign owner_load = owner_req_r.valid && owner_req_r.write && (owner_req_r.addr == OWNER_ADDR)
                   && owner_req_r.wdata[0] && !run_busy && !owner_busy_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owner_req_r  <= '0;
      owner_rsp_r  <= REG_RSP_NONE;
      owner_busy_r <= 1'b0;
    end else begin
      owner_req_r <= reg_req;
      owner_rsp_r <= REG_RSP_NONE;
      if (owner_req_r.valid && (owner_req_r.addr == OWNER_ADDR)) begin
        owner_rsp_r.hit   <= 1'b1;
        owner_rsp_r.err   <= owner_req_r.write && owner_req_r.wdata[0] && !owner_load;
        owner_rsp_r.rdata <= owner_req_r.write ? '0 : REG_DATA_W'(owner_busy_r);
      end
      if (owner_load) begin
        owner_busy_r <= 1'b1;
      end else if (owner_done_pick) begin
        owner_busy_r <= 1'b0;
      end
    end
  end

  // DUT
  // Sequencer and other status inputs are idle. A run ends with a done pulse
  // in any cycle after START.
  mode_reg_t                     mode;
  logic        [     STEP_W-1:0] step_budget;
  logic        [       PC_W-1:0] ucode_addr;
  logic        [    INSTR_W-1:0] ucode_wdata;
  logic        [BYTE_MASK_W-1:0] byte_mask;
  logic        [   NUM_INST-1:0] inst_sel;
  logic        [   BUDGET_W-1:0] toggle_budget;
  logic                          start;
  logic                          mem_start;
  logic                          abort;
  logic                          resume;
  logic                          ucode_we;
  logic                          irq;
  cnt_req_t                      cnt_req;
  status_reg_t                   status;

  assign run_busy = status.busy;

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
      .i_repair_valid (1'b0),
      .i_pass_start   (1'b0),
      .i_stopped_diag (1'b0),
      .i_ra_valid     (1'b0),
      .i_fuse_busy    (owner_busy_r),
      .i_chain_busy   (1'b0),
      .i_fuse_irq     (1'b0),
      .i_rom_mismatch (1'b0),
      .o_cnt_req      (cnt_req),
      .i_cnt          ('0),
      .o_reg_req      (reg_req),
      .i_diag_rsp     (REG_RSP_NONE),
      .i_repair_rsp   (REG_RSP_NONE),
      .i_fuse_rsp     (owner_rsp_r),
      .i_rom_rsp      (REG_RSP_NONE),
      .o_irq          (irq),
      .o_status       (status)
  );

  // GHOST
  // Grants of the last ACCESS_LAT cycles, the waiting time of each master,
  // IRQ_EN as the service order writes it and the value a read in flight must
  // return.
  logic                  gnt;
  logic [ACCESS_LAT-2:0] gnt_hist_r;  // bit k: a grant k + 1 cycles ago
  logic                  tap_gnt_last_r;  // master of the last grant
  logic [    WAIT_W-1:0] tap_wait_r;
  logic [    WAIT_W-1:0] apb_wait_r;
  logic [     IRQ_W-1:0] irq_en_model_r;
  logic                  read_pending_r;
  logic [     IRQ_W-1:0] read_expect_r;
  logic                  tap_irq_write;
  logic                  apb_irq_write;
  logic                  irq_read;
  logic                  past_rst_n_r;
  logic                  run_busy_r;
  logic                  owner_busy_q_r;

  assign gnt = tap_gnt || apb_gnt;

  // A grant marks the access served in the cycle before, so the master still
  // holds the command it was served with.
  assign tap_irq_write = tap_gnt && tap_write && (tap_target == TARGET_IRQ_EN);
  assign apb_irq_write = apb_gnt && apb_write && (apb_target == TARGET_IRQ_EN);
  assign irq_read = (tap_gnt && !tap_write && (tap_target == TARGET_IRQ_EN))
                 || (apb_gnt && !apb_write && (apb_target == TARGET_IRQ_EN));

  always_ff @(posedge i_clk) begin
    past_rst_n_r   <= rst_n;
    run_busy_r     <= rst_n && run_busy;
    owner_busy_q_r <= rst_n && owner_busy_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      gnt_hist_r     <= '0;
      tap_gnt_last_r <= 1'b0;
      tap_wait_r     <= '0;
      apb_wait_r     <= '0;
      irq_en_model_r <= '0;
      read_pending_r <= 1'b0;
      read_expect_r  <= '0;
    end else begin
      gnt_hist_r <= {gnt_hist_r[ACCESS_LAT-3:0], gnt};
      if (gnt) tap_gnt_last_r <= tap_gnt;
      tap_wait_r <= (tap_req && !tap_gnt && (tap_wait_r != '1)) ? tap_wait_r + 1'b1 : '0;
      apb_wait_r <= (apb_req && !apb_gnt && (apb_wait_r != '1)) ? apb_wait_r + 1'b1 : '0;
      if (tap_irq_write) irq_en_model_r <= tap_data;
      if (apb_irq_write) irq_en_model_r <= apb_data;
      if (irq_read) begin
        read_pending_r <= 1'b1;
        read_expect_r  <= irq_en_model_r;
      end else if (tap_ack || apb_ack) begin
        read_pending_r <= 1'b0;
      end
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
    owner_load, tap_req && apb_req && rst_n, read_pending_r && (tap_ack || apb_ack), start
  };

  // PROPERTIES, PROOF FORM
  // Immediate assertions and single-expression properties for SymbiYosys.
  // A request waits at most for the rest of an access of its own master and
  // one access of the other, and the grant comes a cycle after service.
  a_one_grant_f :
  assert property (@(posedge i_clk) !rst_n || !(tap_gnt && apb_gnt));

  a_grant_requested_f :
  assert property (@(posedge i_clk) !rst_n || ((!tap_gnt || tap_req) && (!apb_gnt || apb_req)));

  a_one_in_flight_f :
  assert property (@(posedge i_clk) !rst_n || !gnt || (gnt_hist_r == '0));

  a_ack_after_r_f :
  assert property (@(posedge i_clk) !rst_n
    || ((tap_ack == (gnt_hist_r[ACCESS_LAT-2] && tap_gnt_last_r))
    && (apb_ack == (gnt_hist_r[ACCESS_LAT-2] && !tap_gnt_last_r))));

  a_no_starve_f :
  assert property (@(posedge i_clk) !rst_n
    || ((tap_wait_r <= WAIT_W'(2 * ACCESS_LAT - 1)) && (apb_wait_r <= WAIT_W'(2 * ACCESS_LAT - 1))));

  a_tap_first_f :
  assert property (@(posedge i_clk) !rst_n || past_rst_n_r || !tap_req || !apb_req
    || !u_regfile.serve || u_regfile.tap_wins);

  a_read_value_f :
  assert property (@(posedge i_clk) !rst_n || !read_pending_r || !(tap_ack || apb_ack)
    || ((tap_rdata == REG_DATA_W'(read_expect_r)) && !tap_err));

  a_one_read_port_f :
  assert property (@(posedge i_clk) (tap_rdata == apb_rdata) && (tap_err == apb_err));

  a_start_not_owner_busy_f :
  assert property (@(posedge i_clk) !rst_n || !start || !owner_busy_q_r);

  a_run_or_owner_f :
  assert property (@(posedge i_clk) !rst_n || !(run_busy && owner_busy_r));

  a_clear_with_start_f :
  assert property (@(posedge i_clk) !rst_n || (cnt_req.clear == start));

  a_mem_start_f :
  assert property (@(posedge i_clk) !rst_n || (mem_start == (start && (mode.src != SRC_ROM_TEST))));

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
  assert property (@(posedge i_clk) disable iff (!rst_n) !(tap_gnt && apb_gnt));

  a_tap_grant_requested :
  assert property (@(posedge i_clk) tap_gnt |-> tap_req);

  a_apb_grant_requested :
  assert property (@(posedge i_clk) apb_gnt |-> apb_req);

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!rst_n) gnt |-> gnt_hist_r == '0);

  a_tap_ack_after_r :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    tap_ack == (gnt_hist_r[ACCESS_LAT-2] && tap_gnt_last_r));

  a_apb_ack_after_r :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    apb_ack == (gnt_hist_r[ACCESS_LAT-2] && !tap_gnt_last_r));

  a_no_starve :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    tap_wait_r <= WAIT_W'(2 * ACCESS_LAT - 1) && apb_wait_r <= WAIT_W'(2 * ACCESS_LAT - 1));

  a_tap_first :
  assert property (@(posedge i_clk) !rst_n ##1 rst_n && tap_req && apb_req && u_regfile.serve
    |-> u_regfile.tap_wins);

  a_read_value :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    read_pending_r && (tap_ack || apb_ack) |-> tap_rdata == REG_DATA_W'(read_expect_r) && !tap_err);

  a_one_read_port :
  assert property (@(posedge i_clk) tap_rdata == apb_rdata && tap_err == apb_err);

  a_start_not_owner_busy :
  assert property (@(posedge i_clk) disable iff (!rst_n) start |-> !owner_busy_q_r);

  a_run_or_owner :
  assert property (@(posedge i_clk) disable iff (!rst_n) !(run_busy && owner_busy_r));

  a_clear_with_start :
  assert property (@(posedge i_clk) disable iff (!rst_n) cnt_req.clear == start);

  a_mem_start :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    mem_start == (start && mode.src != SRC_ROM_TEST));

  a_run_cycles_saturates :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    run_cycles == '1 |=> start || run_cycles == '1);
`endif

endmodule
