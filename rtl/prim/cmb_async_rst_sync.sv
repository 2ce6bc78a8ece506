// Reset synchronizer that asserts without a clock and releases after STAGES clocks.
module cmb_async_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  // The assertions of the units behind this reset sample it as well
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] release_r;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      release_r <= {release_r[STAGES-2:0], 1'b1};
    end
  end

  // The output leaves a flop, so the asynchronous reset pins it drives never
  // see a glitch.
  assign o_rst_n = release_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_stages :
    assert (STAGES >= 2)
    else $error("cmb_async_rst_sync needs at least two stages");
  end

  a_release_late :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rst_n)
  else $error("reset released on the first clock after the pin");
`endif

endmodule
