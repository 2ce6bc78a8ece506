// Register file wrapper with one write and one read port, one cycle of read latency.
module cmb_rf_1r1w #(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // BEHAVIORAL ARRAY
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // Read before write on the same address returns the old entry.
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      assert (32'(i_waddr) < DEPTH)
      else $error("cmb_rf_1r1w write address %0d out of range", i_waddr);
    end
    if (i_re) begin
      assert (32'(i_raddr) < DEPTH)
      else $error("cmb_rf_1r1w read address %0d out of range", i_raddr);
    end
  end
`endif

endmodule
