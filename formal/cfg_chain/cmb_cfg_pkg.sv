// Instance table of the repair chain proof, three segments of 19, 9 and 28 bits.
package cmb_cfg_pkg;

  // The chain proof reads only the instance count and the spare counts.
  /* verilator lint_off UNUSEDPARAM */

  import cmb_pkg::*;

  localparam int unsigned NUM_INST = 3;

  localparam inst_cfg_t TINY = '{
      depth: 2,
      banks: 1,
      rows: 2,
      colmux: 1,
      width: 1,
      read_lat: 1,
      ecc: 0,
      byte_write: 0,
      spare_rows: 0,
      spare_cols: 0,
      weight: 1,
      col_map: col_map_identity(),
      bit_map: bit_map_identity()
  };

  // One spare row, one spare column, then both
  localparam inst_cfg_t INST[NUM_INST] = '{
      '{
          depth: TINY.depth,
          banks: TINY.banks,
          rows: TINY.rows,
          colmux: TINY.colmux,
          width: TINY.width,
          read_lat: TINY.read_lat,
          ecc: TINY.ecc,
          byte_write: TINY.byte_write,
          spare_rows: 1,
          spare_cols: 0,
          weight: TINY.weight,
          col_map: TINY.col_map,
          bit_map: TINY.bit_map
      },
      '{
          depth: TINY.depth,
          banks: TINY.banks,
          rows: TINY.rows,
          colmux: TINY.colmux,
          width: TINY.width,
          read_lat: TINY.read_lat,
          ecc: TINY.ecc,
          byte_write: TINY.byte_write,
          spare_rows: 0,
          spare_cols: 1,
          weight: TINY.weight,
          col_map: TINY.col_map,
          bit_map: TINY.bit_map
      },
      '{
          depth: TINY.depth,
          banks: TINY.banks,
          rows: TINY.rows,
          colmux: TINY.colmux,
          width: TINY.width,
          read_lat: TINY.read_lat,
          ecc: TINY.ecc,
          byte_write: TINY.byte_write,
          spare_rows: 1,
          spare_cols: 1,
          weight: TINY.weight,
          col_map: TINY.col_map,
          bit_map: TINY.bit_map
      }
  };

  /* verilator lint_on UNUSEDPARAM */

endpackage
