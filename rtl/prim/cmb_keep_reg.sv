// Register stage that synthesis keeps apart from its identical copies.

// Yosys merges registers that share their input and would fold a fan-out tree
// back into one register per level. The kept hierarchy stops the merge.
(* keep_hierarchy *)
module cmb_keep_reg #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_r <= RESET_VALUE;
    end else begin
      q_r <= i_d;
    end
  end

  assign o_q = q_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic live_q;  // a cycle out of reset

  always_ff @(posedge i_clk) begin
    live_q <= i_rst_n;
  end

  a_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_q |-> (o_q == $past(i_d)))
  else $error("cmb_keep_reg: output does not follow the input");
`endif

endmodule
