// Instance table of the layout build, eight fakeram macros in four shapes.
package cmb_cfg_pkg;

  // Every unit and build reads only part of these constants.
  /* verilator lint_off UNUSEDPARAM */

  import cmb_pkg::*;

  // BUILD OPTIONS
  localparam bit HAS_REPAIR = 1'b1;
  localparam bit HAS_DIAG = 1'b1;
  localparam bit HAS_ROM = 1'b0;
  localparam bit HAS_APB = 1'b1;
  localparam bit HAS_TRANSPARENT = 1'b1;

  localparam int unsigned NUM_INST = 8;
  localparam int unsigned NUM_ROM = 1;  // kept for port widths, unused without HAS_ROM

  // SRAM INSTANCES
  // The macros expose a plain word address and have no spares, so spare counts are
  // zero and the repair ports are tied off at the layout top.
  localparam inst_cfg_t INST[NUM_INST] = '{
      '{
          depth: 256,
          banks: 1,
          rows: 256,
          colmux: 1,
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
          depth: 256,
          banks: 1,
          rows: 256,
          colmux: 1,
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
          depth: 256,
          banks: 1,
          rows: 256,
          colmux: 1,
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
          depth: 64,
          banks: 1,
          rows: 64,
          colmux: 1,
          width: 21,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 0,
          spare_cols: 0,
          weight: 2,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      },
      '{
          depth: 64,
          banks: 1,
          rows: 64,
          colmux: 1,
          width: 21,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 0,
          spare_cols: 0,
          weight: 2,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      },
      '{
          depth: 128,
          banks: 1,
          rows: 128,
          colmux: 1,
          width: 64,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 0,
          spare_cols: 0,
          weight: 8,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      },
      '{
          depth: 128,
          banks: 1,
          rows: 128,
          colmux: 1,
          width: 64,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 0,
          spare_cols: 0,
          weight: 8,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      },
      '{
          depth: 2048,
          banks: 1,
          rows: 2048,
          colmux: 1,
          width: 39,
          read_lat: 1,
          ecc: 0,
          byte_write: 0,
          spare_rows: 0,
          spare_cols: 0,
          weight: 5,
          col_map: col_map_identity(),
          bit_map: bit_map_identity()
      }
  };

  localparam rom_cfg_t ROM[NUM_ROM] = '{'{depth: 256, width: 16, read_lat: 1}};

  /* verilator lint_on UNUSEDPARAM */

endpackage
