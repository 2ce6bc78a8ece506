// Model of the ASAP7 flop DFFASRHQNx1 for gate-level runs in Verilator.
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  logic state_n;

  // Set wins over reset, as in the flow's model
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) state_n <= 1'b0;
    else if (!RESETN) state_n <= 1'b1;
    else state_n <= ~D;
  end

  // The pins also act as levels, so a pin that is low from the first time
  // step forces the output without an edge. SETN rising while RESETN is low
  // is not modeled, because the netlist ties one of the two pins high.
  assign QN = !SETN ? 1'b0 : !RESETN ? 1'b1 : state_n;

endmodule
