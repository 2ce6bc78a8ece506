// Core and power-on reset synchronizers, laid out as a unit of their own.
module cmb_reset (
    input  logic i_clk,
    input  logic i_rst_n,     // core reset pin
    input  logic i_por_n,     // power-on reset pin
    output logic o_rst_n,     // core reset, held by either pin
    output logic o_por_rst_n
);

  // The release leaves the last synchronizer flop through the AND of each
  // synchronizer, which the layout of this unit times up to the outputs.
  logic core_pins_n;

  assign core_pins_n = i_rst_n & i_por_n;

  cmb_rst_sync u_core_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(core_pins_n),
      .o_rst_n(o_rst_n)
  );

  cmb_rst_sync u_por_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_por_n),
      .o_rst_n(o_por_rst_n)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_por_holds_core :
  assert property (@(posedge i_clk) !o_por_rst_n |-> !o_rst_n)
  else $error("core left reset before the power-on reset");
`endif

endmodule
