// Word code, CRC and shared types of the fuse controller.
package cmb_fuse_pkg;

  import cmb_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // WIDTHS
  localparam int unsigned FUSE_POS_W = FUSE_ADDR_W + 1;  // word position, holds 256
  localparam int unsigned FUSE_LEN_W = 8;  // segment length in words
  localparam int unsigned FUSE_COUNT_W = 8;
  localparam int unsigned SENSE_W = 8;
  localparam int unsigned PULSE_W = 16;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned ATTEMPT_W = RETRY_W + 1;  // holds 16
  localparam int unsigned SPARE_W = MAX_SPARE_ROWS + MAX_SPARE_COLS;

  // IMAGE CONSTANTS
  localparam logic [FUSE_POS_W-1:0] FUSE_END = FUSE_POS_W'(FUSE_WORDS);
  localparam logic [FUSE_LEN_W-1:0] SEGMENT_LEN_MIN = 8'd7;
  localparam logic [FUSE_LEN_W-1:0] LENGTH_CHECK_POLY = 8'h07;  // CRC-8/SMBUS
  localparam logic [FUSE_DATA_W-1:0] CRC_INIT = '1;  // also the final XOR
  localparam logic [FUSE_WORD_W-1:0] FUSE_ALL_ONES = '1;

  // Hsiao columns of data bits 31 down to 0, all of weight three
  localparam logic [FUSE_DATA_W-1:0][FUSE_CHECK_W-1:0] HSIAO_COLUMNS = {
    7'h62,
    7'h61,
    7'h58,
    7'h54,
    7'h52,
    7'h51,
    7'h4C,
    7'h4A,
    7'h49,
    7'h46,
    7'h45,
    7'h43,
    7'h38,
    7'h34,
    7'h32,
    7'h31,
    7'h2C,
    7'h2A,
    7'h29,
    7'h26,
    7'h25,
    7'h23,
    7'h1C,
    7'h1A,
    7'h19,
    7'h16,
    7'h15,
    7'h13,
    7'h0E,
    7'h0D,
    7'h0B,
    7'h07
  };

  // READ RESULT
  typedef struct packed {
    logic [FUSE_WORD_W-1:0] raw;
    logic [FUSE_DATA_W-1:0] data;           // corrected data bits
    logic                   corrected;      // the syndrome matched one column
    logic                   uncorrectable;
    logic                   blank;          // at most one bit set
    logic                   void_word;      // at most one bit clear
  } fuse_read_t;

  // SCAN RESULT
  typedef struct packed {
    logic                    blank;
    logic                    corrupt;
    logic                    partial;         // RECOVER can repair the word at recover_pos
    logic                    partial_commit;  // that word is a partial commit word, else a header
    logic [FUSE_POS_W-1:0]   recover_pos;
    logic                    interrupted;
    logic                    void_seen;
    logic [FUSE_POS_W-1:0]   image_end;       // header position at which the walk stopped
    logic [FUSE_COUNT_W-1:0] segments;
    logic [FUSE_COUNT_W-1:0] records;
  } fuse_scan_t;

  // CONSTANT TABLES
  function automatic logic [FUSE_CHECK_W-1:0][FUSE_DATA_W-1:0] hsiao_rows();
    logic [FUSE_CHECK_W-1:0][FUSE_DATA_W-1:0] rows;
    for (int unsigned c = 0; c < FUSE_CHECK_W; c++) begin
      for (int unsigned j = 0; j < FUSE_DATA_W; j++) rows[c][j] = HSIAO_COLUMNS[j][c];
    end
    return rows;
  endfunction

  localparam logic [FUSE_CHECK_W-1:0][FUSE_DATA_W-1:0] HSIAO_ROWS = hsiao_rows();

  // Row o holds the input bits that reach CRC bit o after one 32-bit word of
  // the reflected CRC-32C, so each step is one XOR tree per bit.
  function automatic logic [FUSE_DATA_W-1:0][FUSE_DATA_W-1:0] crc_rows();
    logic [FUSE_DATA_W-1:0][FUSE_DATA_W-1:0] rows;
    logic [FUSE_DATA_W-1:0] poly_reflected;
    logic [FUSE_DATA_W-1:0] state;
    for (int unsigned b = 0; b < FUSE_DATA_W; b++) begin
      poly_reflected[b] = CRC32C_POLY[FUSE_DATA_W-1-b];
    end
    rows = '0;
    for (int unsigned j = 0; j < FUSE_DATA_W; j++) begin
      state = FUSE_DATA_W'(1) << j;
      for (int unsigned step = 0; step < FUSE_DATA_W; step++) begin
        state = (state >> 1) ^ (state[0] ? poly_reflected : '0);
      end
      for (int unsigned o = 0; o < FUSE_DATA_W; o++) rows[o][j] = state[o];
    end
    return rows;
  endfunction

  localparam logic [FUSE_DATA_W-1:0][FUSE_DATA_W-1:0] CRC_ROWS = crc_rows();

  // WORD CODE
  function automatic logic [FUSE_CHECK_W-1:0] fuse_check_bits(input logic [FUSE_DATA_W-1:0] data);
    logic [FUSE_CHECK_W-1:0] check;
    for (int unsigned c = 0; c < FUSE_CHECK_W; c++) check[c] = ^(data & HSIAO_ROWS[c]);
    return check;
  endfunction

  function automatic logic [FUSE_WORD_W-1:0] fuse_encode(input logic [FUSE_DATA_W-1:0] data);
    return {fuse_check_bits(data), data};
  endfunction

  localparam logic [FUSE_WORD_W-1:0] FUSE_COMMIT_WORD = fuse_encode(FUSE_COMMIT);

  // Balanced OR tree that also flags a second set bit
  function automatic logic at_most_one(input logic [63:0] bits);
    logic [63:0] any_set;
    logic [63:0] many_set;
    any_set  = bits;
    many_set = '0;
    for (int unsigned width = 32; width >= 1; width = width >> 1) begin
      for (int unsigned i = 0; i < width; i++) begin
        many_set[i] = many_set[2*i] | many_set[2*i+1] | (any_set[2*i] & any_set[2*i+1]);
        any_set[i]  = any_set[2*i] | any_set[2*i+1];
      end
    end
    return !many_set[0];
  endfunction

  function automatic fuse_read_t fuse_decode(input logic [FUSE_WORD_W-1:0] raw);
    fuse_read_t                    result;
    logic       [FUSE_CHECK_W-1:0] syndrome;
    logic       [ FUSE_DATA_W-1:0] flip;
    logic                          check_flip;
    logic       [ FUSE_WORD_W-1:0] inverted;
    // Inverted at word width, because a cast around the inversion would set
    // the pad bits as well.
    inverted = ~raw;
    syndrome = fuse_check_bits(raw[FUSE_DATA_W-1:0]) ^ raw[FUSE_WORD_W-1:FUSE_DATA_W];
    for (int unsigned j = 0; j < FUSE_DATA_W; j++) flip[j] = (syndrome == HSIAO_COLUMNS[j]);
    check_flip           = (syndrome != '0) && at_most_one(64'(syndrome));
    result.raw           = raw;
    result.data          = raw[FUSE_DATA_W-1:0] ^ flip;
    result.corrected     = (|flip) || check_flip;
    result.uncorrectable = (syndrome != '0) && !result.corrected;
    result.blank         = at_most_one(64'(raw));
    result.void_word     = at_most_one(64'(inverted));
    return result;
  endfunction

  // SEGMENT HEADER
  // CRC-8 of the length, which keeps any two valid headers six bits apart.
  // The loop unrolls into an XOR of at most four length bits per check bit.
  function automatic logic [FUSE_LEN_W-1:0] length_check(input logic [FUSE_LEN_W-1:0] length);
    logic [FUSE_LEN_W-1:0] crc;
    crc = length;
    for (int unsigned step = 0; step < FUSE_LEN_W; step++) begin
      crc = (crc << 1) ^ (crc[FUSE_LEN_W-1] ? LENGTH_CHECK_POLY : '0);
    end
    return crc;
  endfunction

  function automatic logic [FUSE_DATA_W-1:0] fuse_header(input logic [FUSE_LEN_W-1:0] length);
    return {FUSE_HEADER_TAG, length_check(length), length};
  endfunction

  // CRC-32C
  function automatic logic [FUSE_DATA_W-1:0] crc32c_step(input logic [FUSE_DATA_W-1:0] crc,
                                                         input logic [FUSE_DATA_W-1:0] data);
    logic [FUSE_DATA_W-1:0] mixed;
    logic [FUSE_DATA_W-1:0] next;
    mixed = crc ^ data;
    for (int unsigned o = 0; o < FUSE_DATA_W; o++) next[o] = ^(mixed & CRC_ROWS[o]);
    return next;
  endfunction

  // BIT SEARCH
  // Isolates the lowest set bit and encodes it with one OR tree per index bit.
  function automatic logic [5:0] lowest_set(input logic [63:0] bits);
    logic [63:0] lowest;
    logic [63:0] select;
    logic [ 5:0] index;
    lowest = bits & (~bits + 64'd1);
    for (int unsigned b = 0; b < 6; b++) begin
      for (int unsigned j = 0; j < 64; j++) select[j] = ((j >> b) & 1) != 0;
      index[b] = |(lowest & select);
    end
    return index;
  endfunction

  function automatic logic [6:0] count_set(input logic [63:0] bits);
    logic [63:0][6:0] sums;
    for (int unsigned i = 0; i < 64; i++) sums[i] = 7'(bits[i]);
    for (int unsigned width = 32; width >= 1; width = width >> 1) begin
      for (int unsigned i = 0; i < width; i++) sums[i] = sums[2*i] + sums[2*i+1];
    end
    return sums[0];
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
