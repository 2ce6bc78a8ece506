// Model of the ASAP7 flop DFFHQx4 for gate-level runs in Verilator.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  // Written with a nonblocking assignment because the flow's model updates its
  // table primitive with a blocking write, which the Verilator schedule can
  // place before another flop reads it on the same edge.
  always_ff @(posedge CLK) Q <= D;

endmodule
