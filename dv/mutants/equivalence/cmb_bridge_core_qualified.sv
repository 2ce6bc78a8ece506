// Core-side register bridge with the write flag seen only while a request is raised.
module cmb_bridge_core_qualified
  import cmb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_tck_req,
    input  logic                  i_tck_write,
    input  logic [REG_ADDR_W-1:0] i_tck_addr,
    input  logic [REG_DATA_W-1:0] i_tck_wdata,
    output logic                  o_tck_ack,
    output logic                  o_tck_met_reset,
    output logic                  o_tck_err,
    output logic [REG_DATA_W-1:0] o_tck_rdata,
    output logic                  o_req,
    output logic                  o_req_write,
    output logic [REG_ADDR_W-1:0] o_req_addr,
    output logic [REG_DATA_W-1:0] o_req_wdata,
    input  logic                  i_gnt,
    input  logic                  i_ack,
    input  logic [REG_DATA_W-1:0] i_ack_rdata,
    input  logic                  i_ack_err
);

  logic req_write;

  cmb_bridge_core u_core (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tck_req      (i_tck_req),
      .i_tck_write    (i_tck_write),
      .i_tck_addr     (i_tck_addr),
      .i_tck_wdata    (i_tck_wdata),
      .o_tck_ack      (o_tck_ack),
      .o_tck_met_reset(o_tck_met_reset),
      .o_tck_err      (o_tck_err),
      .o_tck_rdata    (o_tck_rdata),
      .o_req          (o_req),
      .o_req_write    (req_write),
      .o_req_addr     (o_req_addr),
      .o_req_wdata    (o_req_wdata),
      .i_gnt          (i_gnt),
      .i_ack          (i_ack),
      .i_ack_rdata    (i_ack_rdata),
      .i_ack_err      (i_ack_err)
  );

  // The register file samples the write flag only with a grant, and grants only a raised request
  assign o_req_write = o_req && req_write;

endmodule
