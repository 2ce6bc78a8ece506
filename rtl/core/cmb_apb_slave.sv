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

  logic pending_r;  // granted, waiting for ack
  logic reject_r;  // completing with an error, nothing performed
  logic running_r;  // out of core reset in the previous cycle
  logic met_reset_r;  // this access phase was open when the core reset arrived

  logic access;
  logic strobe_bad;
  logic start_ok;

  // ACCESS PHASE
  assign access      = i_psel & i_penable;
  assign strobe_bad  = i_pwrite & (i_pstrb != 4'hF);
  assign start_ok    = access & !pending_r & !reject_r;

  // An access phase already open when the core reset arrived may have been
  // performed before the reset, so it ends with PSLVERR and is not issued again.
  // One that opened inside the reset was never granted and is performed.
  assign o_req       = start_ok & !strobe_bad & !met_reset_r;
  assign o_req_write = i_pwrite;
  assign o_req_addr  = i_paddr[11:BYTE_ADDR_W];
  assign o_req_wdata = i_pwdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      reject_r  <= 1'b0;
    end else begin
      if (pending_r) begin
        pending_r <= !i_ack;
      end else begin
        pending_r <= o_req & i_gnt;
      end
      reject_r <= start_ok & (strobe_bad | met_reset_r);
    end
  end

  // RESET MARK
  // These two flops must live through a core reset, so only the power-on
  // reset clears them.
  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      running_r   <= 1'b0;
      met_reset_r <= 1'b0;
    end else if (!i_rst_n) begin
      running_r   <= 1'b0;
      met_reset_r <= met_reset_r | (running_r & access);
    end else begin
      running_r   <= 1'b1;
      met_reset_r <= met_reset_r & access;
    end
  end

  // COMPLETION
  assign o_pready  = i_rst_n & (i_ack | reject_r);
  assign o_pslverr = i_rst_n & ((i_ack & i_ack_err) | reject_r);
  assign o_prdata  = i_ack_rdata;

  // Protection attributes and byte offset carry no meaning here
  logic unused;
  assign unused = ^{i_pprot, i_paddr[BYTE_ADDR_W-1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ack_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack |-> pending_r);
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
`endif

endmodule
