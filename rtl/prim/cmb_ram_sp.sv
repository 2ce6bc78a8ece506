// Single-port RAM wrapper with one cycle of read latency.
module cmb_ram_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // BEHAVIORAL ARRAY
  // A technology port replaces this body with a macro of the same ports.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      assert (32'(i_addr) < DEPTH)
      else $error("cmb_ram_sp address %0d out of range", i_addr);
    end
  end
`endif

endmodule
