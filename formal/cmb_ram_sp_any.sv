// Single-port RAM of the sequencer proof, whose every read returns any word.
module cmb_ram_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ WIDTH-1:0] o_rdata
);

  // The word is left undriven, so the proof chooses it at every read. This
  // covers every content of the store, also one that changes during a run.
  logic [WIDTH-1:0] any_word;
  logic [WIDTH-1:0] rdata_r;

`ifdef REPLAY
  // The replay proof keeps the words a program can reach within the step
  // budgets of the proof. Each holds its initial value, which is free.
  localparam int unsigned KEPT = 8;

  logic [WIDTH-1:0] kept_r[KEPT];

  always_ff @(posedge i_clk) begin
    kept_r <= kept_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      rdata_r <= (32'(i_addr) < KEPT) ? kept_r[i_addr[$clog2(KEPT)-1:0]] : any_word;
    end
  end
`else
  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      rdata_r <= any_word;
    end
  end
`endif

  assign o_rdata = rdata_r;

endmodule
