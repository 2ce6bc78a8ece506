// TCK side of the register bridge: request level, held command and response.
module cmb_bridge_tck
  import cmb_pkg::*;
(
    input  logic                         i_tck,
    input  logic                         i_trst_n,         // asserts at once, released with TCK
    input  logic                         i_trst_pin_n,     // TRST ahead of its synchronizer
    input  logic                         i_rst_n,          // Test-Logic-Reset
    input  logic                         i_cmd_valid,
    input  logic                         i_cmd_write,
    input  logic        [REG_ADDR_W-1:0] i_cmd_addr,
    input  logic        [REG_DATA_W-1:0] i_cmd_wdata,
    output regacc_rsp_t                  o_rsp,
    input  logic                         i_rst_pin_n,
    input  logic                         i_por_pin_n,
    output logic                         o_req,
    output logic                         o_req_write,
    output logic        [REG_ADDR_W-1:0] o_req_addr,
    output logic        [REG_DATA_W-1:0] o_req_wdata,
    input  logic                         i_ack,
    input  logic                         i_ack_met_reset,
    input  logic                         i_ack_err,
    input  logic        [REG_DATA_W-1:0] i_ack_rdata
);

  localparam regacc_rsp_t RSP_AFTER_RESET = '{met_reset: 1'b1, default: '0};

  logic                         ack_seen;
  logic                         rst_pin_seen_n;
  logic                         por_pin_seen_n;
  logic                         core_in_reset;
  logic                         accept;
  logic                         response;
  logic                         cancel;
  logic                         launch;
  logic                         pending_r;
  logic                         pending_nxt;
  logic                         req_r;
  logic                         req_nxt;
  logic                         write_r;
  logic                         write_nxt;
  logic        [REG_ADDR_W-1:0] addr_r;
  logic        [REG_ADDR_W-1:0] addr_nxt;
  logic        [REG_DATA_W-1:0] wdata_r;
  logic        [REG_DATA_W-1:0] wdata_nxt;
  regacc_rsp_t                  rsp_r;
  regacc_rsp_t                  rsp_nxt;

  // SYNCHRONIZERS
  // These synchronizers take no reset. After a TAP reset the TCK side must see
  // the true ack and core reset levels at once, not a reset value. The two
  // reset pins are combined after their synchronizers, because an AND in
  // front of them can glitch high when one pin rises as the other falls.
  cmb_sync #(
      .WIDTH(3)
  ) u_sync (
      .i_clk  (i_tck),
      .i_rst_n(1'b1),
      .i_async({i_ack, i_rst_pin_n, i_por_pin_n}),
      .o_sync ({ack_seen, rst_pin_seen_n, por_pin_seen_n})
  );

  assign core_in_reset = !(rst_pin_seen_n && por_pin_seen_n);

  // HANDSHAKE
  // The request rises one TCK after the command is held, so the command is
  // settled for a full TCK period before the core can see the request.
  assign accept = i_cmd_valid && !pending_r;
  assign response = req_r && ack_seen;
  assign cancel = pending_r && !response && core_in_reset;
  assign launch = pending_r && !req_r && !ack_seen && !core_in_reset;

  always_comb begin
    pending_nxt = pending_r;
    req_nxt     = req_r;
    write_nxt   = write_r;
    addr_nxt    = addr_r;
    wdata_nxt   = wdata_r;
    rsp_nxt     = rsp_r;

    if (accept) begin
      pending_nxt = 1'b1;
      write_nxt   = i_cmd_write;
      addr_nxt    = i_cmd_addr;
      wdata_nxt   = i_cmd_wdata;
      rsp_nxt     = '0;
    end else if (response) begin
      pending_nxt       = 1'b0;
      req_nxt           = 1'b0;
      rsp_nxt           = '0;
      rsp_nxt.done      = 1'b1;
      rsp_nxt.met_reset = i_ack_met_reset;
      rsp_nxt.error     = i_ack_err;
      rsp_nxt.rdata     = i_ack_rdata;
    end else if (cancel) begin
      // A command taken while the core is in reset ends here one TCK later. A
      // request already raised may have been performed before the reset.
      pending_nxt        = 1'b0;
      req_nxt            = 1'b0;
      rsp_nxt            = '0;
      rsp_nxt.done       = 1'b1;
      rsp_nxt.core_reset = 1'b1;
      rsp_nxt.error      = 1'b1;
      rsp_nxt.met_reset  = req_r;
    end else if (launch) begin
      req_nxt = 1'b1;
    end
  end

  // TRST clears the handshake state without a TCK edge, so a TAP whose TCK
  // stands still from power-up already shows the core a low request.
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      pending_r <= 1'b0;
      req_r     <= 1'b0;
      rsp_r     <= RSP_AFTER_RESET;
    end else if (!i_rst_n) begin
      pending_r <= 1'b0;
      req_r     <= 1'b0;
      rsp_r     <= RSP_AFTER_RESET;
    end else begin
      pending_r <= pending_nxt;
      req_r     <= req_nxt;
      rsp_r     <= rsp_nxt;
    end
  end

  // HELD COMMAND
  // No reset on purpose. TRST can fall just after the request rose, while the
  // core may still be latching the command, and a cleared command would then
  // be performed as a write that was never sent.
  always_ff @(posedge i_tck) begin
    write_r <= write_nxt;
    addr_r  <= addr_nxt;
    wdata_r <= wdata_nxt;
  end

  // OUTPUTS
  always_comb begin
    o_rsp            = rsp_r;
    o_rsp.pending    = pending_r;
    o_rsp.core_reset = rsp_r.core_reset || core_in_reset;
  end

  assign o_req       = req_r;
  assign o_req_write = write_r;
  assign o_req_addr  = addr_r;
  assign o_req_wdata = wdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Until the first TCK edge a simulation that starts with TRST already low
  // has seen no reset edge, so the checks also stop while the pin is low.
  logic checks_off;

  assign checks_off = !i_rst_n || !i_trst_n || !i_trst_pin_n;

  a_req_held :
  assert property (@(posedge i_tck) disable iff (checks_off)
    req_r && !ack_seen && !core_in_reset |=> req_r)
  else $error("request dropped before ack");

  a_cmd_stable :
  assert property (@(posedge i_tck) disable iff (checks_off) req_r |=> !req_r || ($stable(
      write_r
  ) && $stable(
      addr_r
  ) && $stable(
      wdata_r
  )))
  else $error("command changed while request high");

  a_req_after_ack_low :
  assert property (@(posedge i_tck) disable iff (checks_off) !req_r && ack_seen |=> !req_r)
  else $error("request raised before ack fell");

  a_req_pending :
  assert property (@(posedge i_tck) disable iff (checks_off) req_r |-> pending_r)
  else $error("request high without a pending command");

  // Neither reset touches the held command
  a_cmd_only_on_accept :
  assert property (@(posedge i_tck) !accept |=> $stable(
      write_r
  ) && $stable(
      addr_r
  ) && $stable(
      wdata_r
  ))
  else $error("held command changed without a new command");

  a_no_cmd_in_reset :
  assert property (@(posedge i_tck) disable iff (!i_trst_pin_n) !i_rst_n || !i_trst_n |-> !i_cmd_valid)
  else $error("command arrived while the TCK side is in reset");

  a_pending_not_done :
  assert property (@(posedge i_tck) disable iff (checks_off) pending_r |-> !rsp_r.done)
  else $error("response valid while command pending");

  a_rsp_reserved :
  assert property (@(posedge i_tck) disable iff (checks_off) rsp_r.reserved == '0 && !rsp_r.pending)
  else $error("response register holds reserved bits");

  a_core_reset_shown :
  assert property (@(posedge i_tck) core_in_reset |-> o_rsp.core_reset)
  else $error("core in reset but core_reset clear in the response");

  a_core_reset_refused :
  assert property (@(posedge i_tck) disable iff (checks_off)
    rsp_r.core_reset |-> rsp_r.done && rsp_r.error && rsp_r.rdata == '0)
  else $error("stored core_reset without a refused request");

  // A pin that moves at the sampling edge can be taken either way, so the pin
  // levels are checked only where they held for two edges
  a_pins_seen_high :
  assert property (@(posedge i_tck) (i_rst_pin_n && i_por_pin_n) ##1 (i_rst_pin_n && i_por_pin_n)
    |-> ##1 !core_in_reset)
  else $error("core reset seen while both reset pins were high");

  a_pins_seen_low :
  assert property (@(posedge i_tck) !i_rst_pin_n ##1 !i_rst_pin_n |-> ##1 core_in_reset)
  else $error("i_rst_n low but core reset not seen");

  a_por_seen_low :
  assert property (@(posedge i_tck) !i_por_pin_n ##1 !i_por_pin_n |-> ##1 core_in_reset)
  else $error("i_por_n low but core reset not seen");
`endif

endmodule
