// APB4 slave onto the APB master port of the register file.
module cmb_apb_slave
  import cmb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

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

    // Register file
    output logic                  o_req,
    output logic                  o_req_write,
    output logic [REG_ADDR_W-1:0] o_req_addr,
    output logic [REG_DATA_W-1:0] o_req_wdata,
    input  logic                  i_gnt,
    input  logic                  i_ack,
    input  logic [REG_DATA_W-1:0] i_ack_rdata,
    input  logic                  i_ack_err
);

  localparam int unsigned BYTE_ADDR_W = 2;
  localparam logic [3:0] STROBE_WORD = 4'hF;

  logic                  pending_r;  // granted, waiting for ack
  logic                  reject_r;  // completing with an error, nothing performed
  logic                  running_r;  // out of core reset in the previous cycle
  logic                  met_reset_r;  // this access phase was open when the core reset arrived
  logic                  open_r;  // access phase in this cycle
  logic                  req_r;
  logic                  write_r;
  logic [REG_ADDR_W-1:0] addr_r;
  logic [REG_DATA_W-1:0] wdata_r;
  logic                  strobe_bad_r;

  logic                  setup;
  logic                  access;
  logic                  start_ok;
  logic                  read_ok;
  logic                  pending_nxt;
  logic                  reject_nxt;
  logic                  running_nxt;
  logic                  met_reset_nxt;
  logic                  open_nxt;
  logic                  strobe_bad_nxt;
  logic                  req_nxt;

  // SETUP CAPTURE
  // The request is driven from copies of the bus taken in the setup cycle, which
  // APB4 holds through the access phase, so no APB pin reaches the register file.
  // They have no reset because a transfer set up inside a reset is performed
  // after it, and they are read only in the access phase that follows.
  assign setup = i_psel & !i_penable;
  assign access = i_psel & i_penable;

  assign strobe_bad_nxt = setup ? (i_pwrite & (i_pstrb != STROBE_WORD)) : strobe_bad_r;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      write_r <= i_pwrite;
      addr_r  <= i_paddr[11:BYTE_ADDR_W];
      wdata_r <= i_pwdata;
    end
    strobe_bad_r <= strobe_bad_nxt;
  end

  // ACCESS PHASE
  // Every selected cycle without PREADY leads into an access phase. PREADY is
  // low in reset, so the reset loads PSEL rather than 0. A constant 0 would
  // delay a transfer set up inside the reset by one cycle.
  assign start_ok = open_r & !pending_r & !reject_r;

  always_comb begin
    if (!i_rst_n) begin
      open_nxt    = i_psel;
      pending_nxt = 1'b0;
      reject_nxt  = 1'b0;
    end else begin
      open_nxt    = i_psel & !(i_penable & o_pready);
      pending_nxt = pending_r ? !i_ack : (req_r & i_gnt);
      reject_nxt  = start_ok & (strobe_bad_r | met_reset_r);
    end
  end

  // RESET MARK
  // These two flops must live through a core reset, so only the power-on
  // reset clears them. The mark lasts only while the access phase that met the
  // reset stays open, inside the reset as well. A master reset with the core
  // can drop that transfer, or a second reset can start in the cycle after its
  // PSLVERR, and a transfer set up inside the reset must then be performed.
  always_comb begin
    if (!i_por_n) begin
      running_nxt   = 1'b0;
      met_reset_nxt = 1'b0;
    end else if (!i_rst_n) begin
      running_nxt   = 1'b0;
      met_reset_nxt = (met_reset_r | running_r) & access;
    end else begin
      running_nxt   = 1'b1;
      met_reset_nxt = met_reset_r & access;
    end
  end

  // REQUEST
  // The request leaves a register, so it is formed from the next state of
  // the flops that decide it. An access phase already open when the core reset
  // arrived may have been performed before the reset, so it ends with PSLVERR
  // and is not issued again. One that opened inside the reset was never
  // granted and is performed.
  assign req_nxt = open_nxt & !pending_nxt & !reject_nxt & !strobe_bad_nxt & !met_reset_nxt;

  always_ff @(posedge i_clk) begin
    open_r      <= open_nxt;
    pending_r   <= pending_nxt;
    reject_r    <= reject_nxt;
    running_r   <= running_nxt;
    met_reset_r <= met_reset_nxt;
    req_r       <= req_nxt;
  end

  assign o_req = req_r;
  assign o_req_write = write_r;
  assign o_req_addr = addr_r;
  assign o_req_wdata = wdata_r;

  // COMPLETION
  // The read data register is shared with the TAP, so PRDATA passes it only
  // for a read that the register file served without error.
  assign read_ok = i_rst_n & i_ack & !i_ack_err & !write_r;
  assign o_pready = i_rst_n & (i_ack | reject_r);
  assign o_pslverr = i_rst_n & ((i_ack & i_ack_err) | reject_r);
  assign o_prdata = read_ok ? i_ack_rdata : '0;

  // Protection attributes and byte offset carry no meaning here
  logic unused;
  assign unused = ^{i_pprot, i_paddr[BYTE_ADDR_W-1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ack_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |-> pending_r);
  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt |-> o_req && !pending_r);
  a_req_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt |=> !o_req);
  a_req_same_as_flops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req == (start_ok && !strobe_bad_r && !met_reset_r));
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req && !i_gnt) |=> (o_req && $stable(
      o_req_addr
  ) && $stable(
      o_req_write
  ) && $stable(
      o_req_wdata
  )));
  a_no_req_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ack && reject_r));

  // Bus rules that the setup capture relies on. A master reset with the core
  // may end a transfer early, so they are not checked in reset.
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access);
  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $stable(
      {i_pwrite, i_paddr, i_pwdata, i_pstrb}
  ));
  a_open_tracks_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r == access);

  a_request_from_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req |-> (o_req_write == i_pwrite
      && o_req_addr == i_paddr[11:BYTE_ADDR_W] && o_req_wdata == i_pwdata
      && !(i_pwrite && i_pstrb != STROBE_WORD)));
  a_prdata_zero :
  assert property (@(posedge i_clk) (o_prdata != '0) |-> (access && o_pready && !o_pslverr
      && !i_pwrite));
`endif

endmodule
