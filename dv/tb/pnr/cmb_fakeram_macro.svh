// Shell of one ASAP7 fakeram macro around the behavioral model, under the macro's name and pins.
`ifndef CMB_FAKERAM_MACRO_SVH
`define CMB_FAKERAM_MACRO_SVH

`define CMB_FAKERAM_MACRO(name, depth, width) \
module name ( \
    input  logic                     clk, \
    input  logic                     ce_in, \
    input  logic                     we_in, \
    input  logic [$clog2(depth)-1:0] addr_in, \
    input  logic [      width - 1:0] wd_in, \
    output logic [      width - 1:0] rd_out \
); \
  cmb_fakeram #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .i_clk  (clk), \
      .i_ce   (ce_in), \
      .i_we   (we_in), \
      .i_addr (addr_in), \
      .i_wdata(wd_in), \
      .o_rdata(rd_out) \
  ); \
endmodule

`endif
