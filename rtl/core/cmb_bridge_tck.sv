// TCK side of the register bridge: request level, held command and response.
module cmb_bridge_tck
  import cmb_pkg::*;
(
    input  logic                         i_tck,
    input  logic                         i_rst_n,
    input  logic                         i_cmd_valid,
    input  logic                         i_cmd_write,
    input  logic        [REG_ADDR_W-1:0] i_cmd_addr,
    input  logic        [REG_DATA_W-1:0] i_cmd_wdata,
    output regacc_rsp_t                  o_rsp,
    input  logic                         i_core_rst_raw_n,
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
  logic                         core_rst_n_seen;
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
  // the true ack and core reset levels at once, not a reset value.
  cmb_sync #(
      .WIDTH(2)
  ) u_sync (
      .i_clk  (i_tck),
      .i_rst_n(1'b1),
      .i_async({i_ack, i_core_rst_raw_n}),
      .o_sync ({ack_seen, core_rst_n_seen})
  );

  assign core_in_reset = !core_rst_n_seen;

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

  always_ff @(posedge i_tck) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      req_r     <= 1'b0;
      write_r   <= 1'b0;
      addr_r    <= '0;
      wdata_r   <= '0;
      rsp_r     <= RSP_AFTER_RESET;
    end else begin
      pending_r <= pending_nxt;
      req_r     <= req_nxt;
      write_r   <= write_nxt;
      addr_r    <= addr_nxt;
      wdata_r   <= wdata_nxt;
      rsp_r     <= rsp_nxt;
    end
  end

  // OUTPUTS
  always_comb begin
    o_rsp         = rsp_r;
    o_rsp.pending = pending_r;
  end

  assign o_req       = req_r;
  assign o_req_write = write_r;
  assign o_req_addr  = addr_r;
  assign o_req_wdata = wdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_tck) disable iff (!i_rst_n)
    req_r && !ack_seen && !core_in_reset |=> req_r)
  else $error("request dropped before ack");

  assert property (@(posedge i_tck) disable iff (!i_rst_n) req_r |=> !req_r || ($stable(
      write_r
  ) && $stable(
      addr_r
  ) && $stable(
      wdata_r
  )))
  else $error("command changed while request high");

  assert property (@(posedge i_tck) disable iff (!i_rst_n) !req_r && ack_seen |=> !req_r)
  else $error("request raised before ack fell");

  assert property (@(posedge i_tck) disable iff (!i_rst_n) req_r |-> pending_r)
  else $error("request high without a pending command");

  assert property (@(posedge i_tck) disable iff (!i_rst_n) pending_r |-> !rsp_r.done)
  else $error("response valid while command pending");

  assert property (@(posedge i_tck) disable iff (!i_rst_n) rsp_r.reserved == '0 && !rsp_r.pending)
  else $error("response register holds reserved bits");
`endif

endmodule
