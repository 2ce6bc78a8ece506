// JTAG access to the register file through the TAP and the register bridge.
module cmb_tap_access
  import cmb_pkg::*;
#(
    parameter logic [31:0] IDCODE = IDCODE_RESET
) (
    input  logic                  i_tck,
    input  logic                  i_tms,
    input  logic                  i_tdi,
    // TRST is an asynchronous reset only, and the assertions sample it
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  i_trst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                  o_tdo,
    output logic                  o_tdo_en,
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_rst_pin_n,
    input  logic                  i_por_pin_n,
    output logic                  o_req,
    output logic                  o_req_write,
    output logic [REG_ADDR_W-1:0] o_req_addr,
    output logic [REG_DATA_W-1:0] o_req_wdata,
    input  logic                  i_gnt,
    input  logic                  i_ack,
    input  logic [REG_DATA_W-1:0] i_ack_rdata,
    input  logic                  i_ack_err
);

  // An asynchronous reset, which the assertions also sample
  /* verilator lint_off SYNCASYNCNET */
  logic                         trst_sync_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                         tck_rst_n;
  logic        [      IR_W-1:0] ir;
  logic                         test_logic_reset;
  logic                         capture_dr;
  logic                         shift_dr;
  logic                         update_dr;
  logic                         dr_tdo;
  logic                         cmd_valid;
  logic                         cmd_write;
  logic        [REG_ADDR_W-1:0] cmd_addr;
  logic        [REG_DATA_W-1:0] cmd_wdata;
  regacc_rsp_t                  rsp;
  logic                         tck_req;
  logic                         tck_write;
  logic        [REG_ADDR_W-1:0] tck_addr;
  logic        [REG_DATA_W-1:0] tck_wdata;
  logic                         core_ack;
  logic                         core_met_reset;
  logic                         core_err;
  logic        [REG_DATA_W-1:0] core_rdata;

  // TCK RESET
  // TRST reaches the controller directly and the bridge handshake through a
  // synchronizer that asserts at once and releases at the second TCK edge.
  // Capture-DR acts at the fourth edge after TRST at the earliest, so the late
  // release never meets a scan.
  cmb_async_rst_sync u_tck_rst_sync (
      .i_clk  (i_tck),
      .i_rst_n(i_trst_n),
      .o_rst_n(trst_sync_n)
  );

  assign tck_rst_n = !test_logic_reset;

  // TAP
  cmb_tap_ctrl u_ctrl (
      .i_tck             (i_tck),
      .i_trst_n          (i_trst_n),
      .i_tms             (i_tms),
      .i_tdi             (i_tdi),
      .i_dr_tdo          (dr_tdo),
      .o_tdo             (o_tdo),
      .o_tdo_en          (o_tdo_en),
      .o_ir              (ir),
      .o_test_logic_reset(test_logic_reset),
      .o_capture_dr      (capture_dr),
      .o_shift_dr        (shift_dr),
      .o_update_dr       (update_dr)
  );

  cmb_tap_regs #(
      .IDCODE(IDCODE)
  ) u_regs (
      .i_tck       (i_tck),
      .i_rst_n     (tck_rst_n),
      .i_tdi       (i_tdi),
      .i_ir        (ir),
      .i_capture_dr(capture_dr),
      .i_shift_dr  (shift_dr),
      .i_update_dr (update_dr),
      .i_rsp       (rsp),
      .o_dr_tdo    (dr_tdo),
      .o_cmd_valid (cmd_valid),
      .o_cmd_write (cmd_write),
      .o_cmd_addr  (cmd_addr),
      .o_cmd_wdata (cmd_wdata)
  );

  // BRIDGE
  cmb_bridge_tck u_bridge_tck (
      .i_tck          (i_tck),
      .i_trst_n       (trst_sync_n),
      .i_trst_pin_n   (i_trst_n),
      .i_rst_n        (tck_rst_n),
      .i_cmd_valid    (cmd_valid),
      .i_cmd_write    (cmd_write),
      .i_cmd_addr     (cmd_addr),
      .i_cmd_wdata    (cmd_wdata),
      .o_rsp          (rsp),
      .i_rst_pin_n    (i_rst_pin_n),
      .i_por_pin_n    (i_por_pin_n),
      .o_req          (tck_req),
      .o_req_write    (tck_write),
      .o_req_addr     (tck_addr),
      .o_req_wdata    (tck_wdata),
      .i_ack          (core_ack),
      .i_ack_met_reset(core_met_reset),
      .i_ack_err      (core_err),
      .i_ack_rdata    (core_rdata)
  );

  cmb_bridge_core u_bridge_core (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tck_req      (tck_req),
      .i_tck_write    (tck_write),
      .i_tck_addr     (tck_addr),
      .i_tck_wdata    (tck_wdata),
      .o_tck_ack      (core_ack),
      .o_tck_met_reset(core_met_reset),
      .o_tck_err      (core_err),
      .o_tck_rdata    (core_rdata),
      .o_req          (o_req),
      .o_req_write    (o_req_write),
      .o_req_addr     (o_req_addr),
      .o_req_wdata    (o_req_wdata),
      .i_gnt          (i_gnt),
      .i_ack          (i_ack),
      .i_ack_rdata    (i_ack_rdata),
      .i_ack_err      (i_ack_err)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_in_regacc :
  assert property (@(posedge i_tck) disable iff (!tck_rst_n) cmd_valid |-> ir == IR_REGACC)
  else $error("register command outside REGACC");

  a_no_req_pin_reset :
  assert property (@(posedge i_clk) !(i_rst_pin_n && i_por_pin_n) |=> !o_req)
  else $error("register request while a core reset pin is low");

  // A simulation that starts with TRST low resets at the first TCK edge
  a_tck_rst_trst :
  assert property (@(posedge i_tck) !i_trst_n ##1 !i_trst_n |-> !trst_sync_n)
  else $error("bridge not in reset while TRST is low");

  a_tck_rst_tlr :
  assert property (@(posedge i_tck) test_logic_reset |-> !cmd_valid)
  else $error("register command in Test-Logic-Reset");

  a_tck_rst_no_scan :
  assert property (@(posedge i_tck) disable iff (!i_trst_n) !trst_sync_n |-> !cmd_valid && !capture_dr)
  else $error("scan while the bridge is in TRST");
`endif

endmodule
