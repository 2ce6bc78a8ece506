// Redundancy analysis of one SRAM instance: must-repair on the fly, then exhaustive search.
module cmb_ra
  import cmb_pkg::*;
#(
    parameter int unsigned SPARE_ROWS = 2,  // 0 to 4
    parameter int unsigned SPARE_COLS = 1,  // 0 to 2
    parameter int unsigned WIDTH = 32,      // data bits of the instance
    parameter int unsigned BANK_W = 0,      // bank field width of the instance
    parameter int unsigned ROW_W = 10       // row field width of the instance
) (
    input logic i_clk,
    input logic i_rst_n,

    // pass control
    input logic         i_pass_start,  // drop everything, seed from i_seed
    input repair_word_t i_seed,        // repair applied to the instance now
    input logic         i_seal,        // every compare result of the pass is in

    // compare results, one read per cycle, never stalled
    input logic                  i_cmp_valid,
    input logic [DATA_W_MAX-1:0] i_cmp_bits,   // 1 = failing bit, port bit order
    input mem_addr_t             i_cmp_addr,

    // result, held until the next pass start
    output logic         o_busy,     // sealed, search not finished
    output logic         o_valid,    // verdict and word are final
    output ra_verdict_e  o_verdict,
    output repair_word_t o_word
);

  // Placeholder until the analysis is built.
  assign o_busy    = 1'b0;
  assign o_valid   = 1'b0;
  assign o_verdict = RA_NOT_RUN;
  assign o_word    = '0;

  localparam int unsigned UNUSED_PARAMS = SPARE_ROWS + SPARE_COLS + WIDTH + BANK_W + ROW_W;

  logic unused;
  assign unused = ^{UNUSED_PARAMS[0], i_clk, i_rst_n, i_pass_start, i_seed, i_seal, i_cmp_valid, i_cmp_bits, i_cmp_addr};

endmodule
