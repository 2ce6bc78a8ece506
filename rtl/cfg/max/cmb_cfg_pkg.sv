// Instance table of the max build, 32 instances up to 64K x 144.
package cmb_cfg_pkg;

  // Every unit and build reads only part of these constants.
  /* verilator lint_off UNUSEDPARAM */

  import cmb_pkg::*;

  // BUILD OPTIONS
  localparam bit HAS_REPAIR = 1'b1;
  localparam bit HAS_DIAG = 1'b1;
  localparam bit HAS_ROM = 1'b1;
  localparam bit HAS_APB = 1'b1;

  localparam int unsigned NUM_INST = 32;
  localparam int unsigned NUM_ROM = 4;

  // SRAM INSTANCES
  localparam inst_cfg_t INST[NUM_INST] = '{
    '{depth: 65536, banks: 1, rows: 4096, colmux: 16, width: 144, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 4, spare_cols: 2, weight: 40,
      col_map: col_map_gray(), bit_map: bit_map_pair_swap()},
    '{depth: 48, banks: 1, rows: 24, colmux: 2, width: 16, read_lat: 2,
      ecc: 0, byte_write: 0, spare_rows: 1, spare_cols: 1, weight: 2,
      col_map: col_map_gray(), bit_map: bit_map_pair_swap()},
    '{depth: 320, banks: 2, rows: 40, colmux: 4, width: 20, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 2, spare_cols: 2, weight: 2,
      col_map: col_map_identity(), bit_map: bit_map_reverse(20)},
    '{depth: 512, banks: 1, rows: 64, colmux: 8, width: 32, read_lat: 1,
      ecc: 0, byte_write: 1, spare_rows: 3, spare_cols: 0, weight: 3,
      col_map: col_map_gray(), bit_map: bit_map_identity()},
    '{depth: 6400, banks: 4, rows: 100, colmux: 16, width: 36, read_lat: 2,
      ecc: 1, byte_write: 0, spare_rows: 4, spare_cols: 1, weight: 3,
      col_map: col_map_identity(), bit_map: bit_map_pair_swap()},
    '{depth: 128, banks: 1, rows: 128, colmux: 1, width: 40, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 0, spare_cols: 2, weight: 3,
      col_map: col_map_gray(), bit_map: bit_map_reverse(40)},
    '{depth: 400, banks: 1, rows: 200, colmux: 2, width: 64, read_lat: 1,
      ecc: 0, byte_write: 0, spare_rows: 1, spare_cols: 0, weight: 5,
      col_map: col_map_identity(), bit_map: bit_map_identity()},
    '{depth: 2048, banks: 2, rows: 256, colmux: 4, width: 72, read_lat: 2,
      ecc: 0, byte_write: 0, spare_rows: 2, spare_cols: 1, weight: 5,
      col_map: col_map_gray(), bit_map: bit_map_pair_swap()},
    '{depth: 128, banks: 1, rows: 16, colmux: 8, width: 128, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 3, spare_cols: 2, weight: 9,
      col_map: col_map_identity(), bit_map: bit_map_reverse(128)},
    '{depth: 1536, banks: 4, rows: 24, colmux: 16, width: 144, read_lat: 1,
      ecc: 0, byte_write: 0, spare_rows: 4, spare_cols: 0, weight: 10,
      col_map: col_map_gray(), bit_map: bit_map_identity()},
    '{depth: 40, banks: 1, rows: 40, colmux: 1, width: 8, read_lat: 2,
      ecc: 0, byte_write: 1, spare_rows: 0, spare_cols: 1, weight: 1,
      col_map: col_map_identity(), bit_map: bit_map_pair_swap()},
    '{depth: 128, banks: 1, rows: 64, colmux: 2, width: 16, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 1, spare_cols: 2, weight: 2,
      col_map: col_map_gray(), bit_map: bit_map_reverse(16)},
    '{depth: 800, banks: 2, rows: 100, colmux: 4, width: 20, read_lat: 1,
      ecc: 0, byte_write: 0, spare_rows: 2, spare_cols: 0, weight: 2,
      col_map: col_map_identity(), bit_map: bit_map_identity()},
    '{depth: 1024, banks: 1, rows: 128, colmux: 8, width: 32, read_lat: 2,
      ecc: 0, byte_write: 0, spare_rows: 3, spare_cols: 1, weight: 3,
      col_map: col_map_gray(), bit_map: bit_map_pair_swap()},
    '{depth: 12800, banks: 4, rows: 200, colmux: 16, width: 36, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 4, spare_cols: 2, weight: 3,
      col_map: col_map_identity(), bit_map: bit_map_reverse(36)},
    '{depth: 256, banks: 1, rows: 256, colmux: 1, width: 40, read_lat: 1,
      ecc: 1, byte_write: 0, spare_rows: 0, spare_cols: 0, weight: 3,
      col_map: col_map_gray(), bit_map: bit_map_identity()},
    '{depth: 32, banks: 1, rows: 16, colmux: 2, width: 64, read_lat: 2,
      ecc: 0, byte_write: 0, spare_rows: 1, spare_cols: 1, weight: 5,
      col_map: col_map_identity(), bit_map: bit_map_pair_swap()},
    '{depth: 192, banks: 2, rows: 24, colmux: 4, width: 72, read_lat: 3,
      ecc: 0, byte_write: 1, spare_rows: 2, spare_cols: 2, weight: 5,
      col_map: col_map_gray(), bit_map: bit_map_reverse(72)},
    '{depth: 320, banks: 1, rows: 40, colmux: 8, width: 128, read_lat: 1,
      ecc: 0, byte_write: 0, spare_rows: 3, spare_cols: 0, weight: 9,
      col_map: col_map_identity(), bit_map: bit_map_identity()},
    '{depth: 4096, banks: 4, rows: 64, colmux: 16, width: 144, read_lat: 2,
      ecc: 0, byte_write: 0, spare_rows: 4, spare_cols: 1, weight: 10,
      col_map: col_map_gray(), bit_map: bit_map_pair_swap()},
    '{depth: 100, banks: 1, rows: 100, colmux: 1, width: 8, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 0, spare_cols: 2, weight: 1,
      col_map: col_map_identity(), bit_map: bit_map_reverse(8)},
    '{depth: 256, banks: 1, rows: 128, colmux: 2, width: 16, read_lat: 1,
      ecc: 0, byte_write: 0, spare_rows: 1, spare_cols: 0, weight: 2,
      col_map: col_map_gray(), bit_map: bit_map_identity()},
    '{depth: 1600, banks: 2, rows: 200, colmux: 4, width: 20, read_lat: 2,
      ecc: 0, byte_write: 0, spare_rows: 2, spare_cols: 1, weight: 2,
      col_map: col_map_identity(), bit_map: bit_map_pair_swap()},
    '{depth: 2048, banks: 1, rows: 256, colmux: 8, width: 32, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 3, spare_cols: 2, weight: 3,
      col_map: col_map_gray(), bit_map: bit_map_reverse(32)},
    '{depth: 1024, banks: 4, rows: 16, colmux: 16, width: 36, read_lat: 1,
      ecc: 0, byte_write: 0, spare_rows: 4, spare_cols: 0, weight: 3,
      col_map: col_map_identity(), bit_map: bit_map_identity()},
    '{depth: 24, banks: 1, rows: 24, colmux: 1, width: 40, read_lat: 2,
      ecc: 0, byte_write: 0, spare_rows: 0, spare_cols: 1, weight: 3,
      col_map: col_map_gray(), bit_map: bit_map_pair_swap()},
    '{depth: 80, banks: 1, rows: 40, colmux: 2, width: 64, read_lat: 3,
      ecc: 1, byte_write: 0, spare_rows: 1, spare_cols: 2, weight: 5,
      col_map: col_map_identity(), bit_map: bit_map_reverse(64)},
    '{depth: 512, banks: 2, rows: 64, colmux: 4, width: 72, read_lat: 1,
      ecc: 0, byte_write: 0, spare_rows: 2, spare_cols: 0, weight: 5,
      col_map: col_map_gray(), bit_map: bit_map_identity()},
    '{depth: 800, banks: 1, rows: 100, colmux: 8, width: 128, read_lat: 2,
      ecc: 0, byte_write: 0, spare_rows: 3, spare_cols: 1, weight: 9,
      col_map: col_map_identity(), bit_map: bit_map_pair_swap()},
    '{depth: 8192, banks: 4, rows: 128, colmux: 16, width: 144, read_lat: 3,
      ecc: 0, byte_write: 0, spare_rows: 4, spare_cols: 2, weight: 10,
      col_map: col_map_gray(), bit_map: bit_map_reverse(144)},
    '{depth: 200, banks: 1, rows: 200, colmux: 1, width: 8, read_lat: 1,
      ecc: 0, byte_write: 0, spare_rows: 0, spare_cols: 0, weight: 1,
      col_map: col_map_identity(), bit_map: bit_map_identity()},
    '{depth: 512, banks: 1, rows: 256, colmux: 2, width: 16, read_lat: 2,
      ecc: 0, byte_write: 1, spare_rows: 1, spare_cols: 1, weight: 2,
      col_map: col_map_gray(), bit_map: bit_map_pair_swap()}
  };

  // ROM INSTANCES
  localparam rom_cfg_t ROM[NUM_ROM] = '{
    '{depth: 4096, width: 32, read_lat: 1},
    '{depth: 1000, width: 64, read_lat: 2},
    '{depth: 256, width: 16, read_lat: 3},
    '{depth: 65536, width: 144, read_lat: 3}
  };

  /* verilator lint_on UNUSEDPARAM */

endpackage
