// Instance table of the lean build, with every option left out.
package cmb_cfg_pkg;

  // Every unit and build reads only part of these constants.
  /* verilator lint_off UNUSEDPARAM */

  import cmb_pkg::*;

  // BUILD OPTIONS
  localparam bit HAS_REPAIR = 1'b0;
  localparam bit HAS_DIAG = 1'b0;
  localparam bit HAS_ROM = 1'b0;
  localparam bit HAS_APB = 1'b0;
  localparam bit HAS_TRANSPARENT = 1'b0;

  localparam int unsigned NUM_INST = 3;
  localparam int unsigned NUM_ROM = 1;  // kept for port widths, unused without HAS_ROM

  // SRAM INSTANCES
  localparam inst_cfg_t INST[NUM_INST] = '{
      '{
          depth: 1024,
          banks: 1,
          rows: 256,
          colmux: 4,
          width: 32,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 0,
          spare_cols: 0,
          weight: 4,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      },
      '{
          depth: 384,
          banks: 1,
          rows: 96,
          colmux: 4,
          width: 16,
          read_lat: 2,
          ecc: 0,
          byte_write: 0,
          spare_rows: 0,
          spare_cols: 0,
          weight: 2,
          col_map: col_map_gray(),
          bit_map: bit_map_identity()
      },
      '{
          depth: 256,
          banks: 1,
          rows: 64,
          colmux: 4,
          width: 72,
          read_lat: 3,
          ecc: 0,
          byte_write: 1,
          spare_rows: 0,
          spare_cols: 0,
          weight: 6,
          col_map: col_map_identity(),
          bit_map: bit_map_pair_swap()
      }
  };

  localparam rom_cfg_t ROM[NUM_ROM] = '{'{depth: 256, width: 16, read_lat: 1}};

  /* verilator lint_on UNUSEDPARAM */

endpackage
