// Reset release synchronizer, reset asserts at once and releases after STAGES clocks.
module cmb_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic [STAGES-1:0] release_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      release_r <= {release_r[STAGES-2:0], 1'b1};
    end
  end

  // Assertion is combinational so that the reset reaches the logic in the same
  // cycle as the pin; only the release is delayed.
  assign o_rst_n = i_rst_n & release_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_stages :
    assert (STAGES >= 2)
    else $error("cmb_rst_sync needs at least two stages");
  end
`endif

endmodule
