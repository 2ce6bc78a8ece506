// Background expansion of one instance from the compact slot descriptor.
module cmb_wrap_bg
  import cmb_pkg::*;
#(
    parameter int unsigned INST_IDX = 0
) (
    input  bg_t                        i_bg,
    input  logic                       i_pol,
    input  mem_addr_t                  i_addr,
    output logic      [DATA_W_MAX-1:0] o_data   // bits at and above the width are zero
);

  // INSTANCE SHAPE
  localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[INST_IDX];
  localparam int unsigned ROWS = int'(CFG.rows);
  localparam int unsigned COLMUX = int'(CFG.colmux);
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned BANK_W = $clog2(int'(CFG.banks));
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COL_W = $clog2(COLMUX);
  localparam int unsigned AW = BANK_W + ROW_W + COL_W;

  // SCRAMBLE CONSTANTS
  // With an odd column mux (one column) the physical column parity also
  // depends on the physical bit, so each data bit carries its own offset.
  function automatic logic [DATA_W_MAX-1:0] bit_parity();
    logic [DATA_W_MAX-1:0] parity;
    parity = '0;
    for (int unsigned b = 0; b < WIDTH; b++) begin
      parity[b] = (COLMUX % 2 == 1) ? CFG.bit_map[b][0] : 1'b0;
    end
    return parity;
  endfunction

  function automatic logic [MAX_COLMUX-1:0] col_parity();
    logic [MAX_COLMUX-1:0] parity;
    parity = '0;
    for (int unsigned c = 0; c < COLMUX; c++) parity[c] = CFG.col_map[c][0];
    return parity;
  endfunction

  function automatic logic [DATA_W_MAX-1:0] width_mask();
    logic [DATA_W_MAX-1:0] mask;
    mask = '0;
    for (int unsigned b = 0; b < WIDTH; b++) mask[b] = 1'b1;
    return mask;
  endfunction

  localparam logic [DATA_W_MAX-1:0] BIT_PAR = bit_parity();
  localparam logic [MAX_COLMUX-1:0] COL_PAR = col_parity();
  localparam logic [DATA_W_MAX-1:0] WIDTH_MASK = width_mask();

  // ADDRESS TERMS
  logic row_parity;
  logic col_par;
  logic [ADDR_W_MAX-1:0] lin_index;
  logic [DATA_W_MAX-1:0] checker_bits;
  logic [DATA_W_MAX-1:0] col_stripe;
  logic [DATA_W_MAX-1:0] unique_bits;
  logic [DATA_W_MAX-1:0] walk_hot;
  logic [DATA_W_MAX-1:0] lfsr_bits;
  logic [DATA_W_MAX-1:0] pattern_bits;

  assign row_parity = i_addr.row[0];
  assign col_par = COL_PAR[i_addr.col];

  always_comb begin
    lin_index = '0;
    for (int b = 0; b < int'(COL_W); b++) lin_index[b] = i_addr.col[b];
    for (int b = 0; b < int'(ROW_W); b++) lin_index[COL_W+b] = i_addr.row[b];
    for (int b = 0; b < int'(BANK_W); b++) lin_index[COL_W+ROW_W+b] = i_addr.bank[b];
  end

  assign checker_bits = {DATA_W_MAX{row_parity ^ col_par}} ^ BIT_PAR;
  assign col_stripe   = {DATA_W_MAX{col_par}} ^ BIT_PAR;

  // PER-BIT TERMS
  always_comb begin
    unique_bits = '0;
    walk_hot = '0;
    lfsr_bits = '0;
    for (int unsigned b = 0; b < WIDTH; b++) begin
      if (AW != 0) unique_bits[b] = lin_index[b%((AW==0)?1 : AW)];
      walk_hot[b]  = (i_bg.walk == WALK_W'(b));
      lfsr_bits[b] = i_bg.lfsr[b%LFSR_W];
    end
  end

  // PATTERN SELECT
  always_comb begin
    unique case (i_bg.pattern)
      PAT_SOLID:       pattern_bits = '0;
      PAT_CHECKER:     pattern_bits = checker_bits;
      PAT_ROW_STRIPE:  pattern_bits = {DATA_W_MAX{row_parity}};
      PAT_COL_STRIPE:  pattern_bits = col_stripe;
      PAT_WALK_ONES:   pattern_bits = walk_hot;
      PAT_WALK_ZEROS:  pattern_bits = ~walk_hot;
      PAT_ADDR_UNIQUE: pattern_bits = unique_bits;
      PAT_LFSR:        pattern_bits = lfsr_bits;
      default:         pattern_bits = '0;
    endcase
  end

  assign o_data = (pattern_bits ^ {DATA_W_MAX{i_pol}}) & WIDTH_MASK;

endmodule
