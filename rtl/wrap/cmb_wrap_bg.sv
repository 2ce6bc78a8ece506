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

  localparam logic [DATA_W_MAX-1:0] BIT_PAR = bit_parity();
  localparam logic [MAX_COLMUX-1:0] COL_PAR = col_parity();
  localparam logic [DATA_W_MAX-1:0] WIDTH_MASK = data_width_mask(WIDTH);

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

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [DATA_W_MAX-1:0] ABOVE_AW = {DATA_W_MAX{1'b1}} << AW;
  localparam logic [DATA_W_MAX-1:0] ABOVE_LFSR = {DATA_W_MAX{1'b1}} << LFSR_W;
  localparam logic [ADDR_W_MAX-1:0] COL_MASK = ADDR_W_MAX'((1 << COL_W) - 1);
  localparam logic [ADDR_W_MAX-1:0] ROW_MASK = ADDR_W_MAX'((1 << ROW_W) - 1);
  localparam logic [ADDR_W_MAX-1:0] BANK_MASK = ADDR_W_MAX'((1 << BANK_W) - 1);

  logic [DATA_W_MAX-1:0] seen_pattern;  // output with the polarity taken out
  logic [DATA_W_MAX-1:0] phase_bits;  // pattern with the physical bit parity taken out
  logic [ADDR_W_MAX-1:0] packed_addr;
  logic                  col_in_range;
  logic                  mapped_col_parity;
  logic [DATA_W_MAX-1:0] unique_shift_diff;  // bit b against bit b - aw
  logic [DATA_W_MAX-1:0] lfsr_shift_diff;  // bit b against bit b - 32

  assign seen_pattern = o_data ^ ({DATA_W_MAX{i_pol}} & WIDTH_MASK);
  assign phase_bits = (seen_pattern ^ BIT_PAR) & WIDTH_MASK;
  assign packed_addr = ((ADDR_W_MAX'(i_addr.bank) & BANK_MASK) << (COL_W + ROW_W))
      | ((ADDR_W_MAX'(i_addr.row) & ROW_MASK) << COL_W) | (ADDR_W_MAX'(i_addr.col) & COL_MASK);
  assign col_in_range = (32'(i_addr.col) < COLMUX);
  assign mapped_col_parity = CFG.col_map[i_addr.col][0];
  assign unique_shift_diff = (seen_pattern ^ (seen_pattern << AW)) & WIDTH_MASK;
  assign lfsr_shift_diff = (seen_pattern ^ (seen_pattern << LFSR_W)) & WIDTH_MASK;

  // Deferred, so that inputs that are still settling never report.
  always_comb begin
    a_above_width_zero :
    assert final ((o_data & ~WIDTH_MASK) == '0)
    else $error("cmb_wrap_bg %0d: data above the width", INST_IDX);

    a_polarity_inverts :
    assert final (((o_data ^ pattern_bits) & WIDTH_MASK) == ({DATA_W_MAX{i_pol}} & WIDTH_MASK))
    else $error("cmb_wrap_bg %0d: polarity %0d is not applied to every bit", INST_IDX, i_pol);

    case (i_bg.pattern)
      PAT_SOLID: begin
        a_solid_zero :
        assert final (seen_pattern == '0)
        else $error("cmb_wrap_bg %0d: solid background is not all zero", INST_IDX);
      end

      PAT_CHECKER: begin
        a_checker_uniform :
        assert final (phase_bits == '0 || phase_bits == WIDTH_MASK)
        else $error("cmb_wrap_bg %0d: checkerboard differs between bits", INST_IDX);

        a_checker_parity :
        assert final (!col_in_range || phase_bits[0] == (i_addr.row[0] ^ mapped_col_parity))
        else
          $error(
              "cmb_wrap_bg %0d: checkerboard phase wrong at row %0d column %0d",
              INST_IDX,
              i_addr.row,
              i_addr.col
          );
      end

      PAT_ROW_STRIPE: begin
        a_row_stripe :
        assert final (seen_pattern == ({DATA_W_MAX{i_addr.row[0]}} & WIDTH_MASK))
        else $error("cmb_wrap_bg %0d: row stripe does not follow row %0d", INST_IDX, i_addr.row);
      end

      PAT_COL_STRIPE: begin
        a_col_stripe_uniform :
        assert final (phase_bits == '0 || phase_bits == WIDTH_MASK)
        else $error("cmb_wrap_bg %0d: column stripe differs between bits", INST_IDX);

        a_col_stripe_parity :
        assert final (!col_in_range || phase_bits[0] == mapped_col_parity)
        else $error("cmb_wrap_bg %0d: column stripe wrong at column %0d", INST_IDX, i_addr.col);
      end

      PAT_WALK_ONES: begin
        a_walk_ones_single :
        assert final (seen_pattern == (WIDTH_MASK & (DATA_W_MAX'(1) << i_bg.walk)))
        else $error("cmb_wrap_bg %0d: walking one not alone at %0d", INST_IDX, i_bg.walk);
      end

      PAT_WALK_ZEROS: begin
        a_walk_zeros_single :
        assert final (seen_pattern == (WIDTH_MASK & ~(DATA_W_MAX'(1) << i_bg.walk)))
        else $error("cmb_wrap_bg %0d: walking zero not alone at %0d", INST_IDX, i_bg.walk);
      end

      PAT_ADDR_UNIQUE: begin
        a_unique_low_bits :
        assert final (((seen_pattern ^ DATA_W_MAX'(packed_addr)) & ~ABOVE_AW & WIDTH_MASK) == '0)
        else $error("cmb_wrap_bg %0d: address bits wrong for address %h", INST_IDX, i_addr);

        a_unique_repeats :
        assert final ((AW == 0) ? (seen_pattern == '0) : (unique_shift_diff & ABOVE_AW) == '0)
        else $error("cmb_wrap_bg %0d: address bits do not repeat every %0d bits", INST_IDX, AW);
      end

      PAT_LFSR: begin
        a_lfsr_low_word :
        assert final (((seen_pattern ^ DATA_W_MAX'(i_bg.lfsr)) & ~ABOVE_LFSR & WIDTH_MASK) == '0)
        else $error("cmb_wrap_bg %0d: low word differs from LFSR %h", INST_IDX, i_bg.lfsr);

        a_lfsr_repeats :
        assert final ((lfsr_shift_diff & ABOVE_LFSR) == '0)
        else $error("cmb_wrap_bg %0d: LFSR word does not repeat every %0d bits", INST_IDX, LFSR_W);
      end
    endcase
  end
`endif

endmodule
