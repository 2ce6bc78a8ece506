// Multi-flop synchronizer for level signals entering a clock domain.
module cmb_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_async};
    end
  end

  assign o_sync = stage_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_stages :
    assert (STAGES >= 2)
    else $error("cmb_sync needs at least two stages");
  end
`endif

endmodule
