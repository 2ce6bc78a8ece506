// Instance table of the default build.
package cmb_cfg_pkg;

  // Every unit and build reads only part of these constants.
  /* verilator lint_off UNUSEDPARAM */

  import cmb_pkg::*;

  // BUILD OPTIONS
  localparam bit HAS_REPAIR = 1'b1;
  localparam bit HAS_DIAG = 1'b1;
  localparam bit HAS_ROM = 1'b1;
  localparam bit HAS_APB = 1'b1;
  localparam bit HAS_TRANSPARENT = 1'b1;

  localparam int unsigned NUM_INST = 8;
  localparam int unsigned NUM_ROM = 1;

  // SRAM INSTANCES
  localparam inst_cfg_t INST[NUM_INST] = '{
      // 4096 x 32, column mux 4
      '{
          depth: 4096,
          banks: 1,
          rows: 1024,
          colmux: 4,
          width: 32,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 2,
          spare_cols: 1,
          weight: 8,
          col_map: col_map_gray(),
          bit_map: bit_map_identity()
      },
      // 2048 x 64, column mux 8
      '{
          depth: 2048,
          banks: 1,
          rows: 256,
          colmux: 8,
          width: 64,
          read_lat: 2,
          ecc: 0,
          byte_write: 0,
          spare_rows: 4,
          spare_cols: 2,
          weight: 12,
          col_map: col_map_identity(),
          bit_map: bit_map_pair_swap()
      },
      // 1024 x 16, column mux 4
      '{
          depth: 1024,
          banks: 1,
          rows: 256,
          colmux: 4,
          width: 16,
          read_lat: 3,
          ecc: 0,
          byte_write: 0,
          spare_rows: 1,
          spare_cols: 0,
          weight: 3,
          col_map: col_map_gray(),
          bit_map: bit_map_reverse(16)
      },
      // 512 x 8, column mux 8
      '{
          depth: 512,
          banks: 1,
          rows: 64,
          colmux: 8,
          width: 8,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 0,
          spare_cols: 2,
          weight: 1,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      },
      // 640 x 64 with ECC, 160 rows
      '{
          depth: 640,
          banks: 1,
          rows: 160,
          colmux: 4,
          width: 64,
          read_lat: 2,
          ecc: 1,
          byte_write: 0,
          spare_rows: 2,
          spare_cols: 2,
          weight: 10,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      },
      // 1536 x 144, 384 rows
      '{
          depth: 1536,
          banks: 1,
          rows: 384,
          colmux: 4,
          width: 144,
          read_lat: 3,
          ecc: 0,
          byte_write: 0,
          spare_rows: 4,
          spare_cols: 2,
          weight: 24,
          col_map: col_map_gray(),
          bit_map: bit_map_pair_swap()
      },
      // 256 x 40 byte write, two banks
      '{
          depth: 256,
          banks: 2,
          rows: 32,
          colmux: 4,
          width: 40,
          read_lat: 2,
          ecc: 0,
          byte_write: 1,
          spare_rows: 1,
          spare_cols: 1,
          weight: 4,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      },
      // 8192 x 20, two banks, column mux 8
      '{
          depth: 8192,
          banks: 2,
          rows: 512,
          colmux: 8,
          width: 20,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 3,
          spare_cols: 0,
          weight: 5,
          col_map: col_map_gray(),
          bit_map: bit_map_identity()
      }
  };

  // ROM INSTANCES
  localparam rom_cfg_t ROM[NUM_ROM] = '{'{depth: 1024, width: 32, read_lat: 1}};

  /* verilator lint_on UNUSEDPARAM */

endpackage
