// Instance table of the nine-instance proofs, enough for a two-level fabric tree.
package cmb_cfg_pkg;

  // The fabric proof reads only the instance count.
  /* verilator lint_off UNUSEDPARAM */

  import cmb_pkg::*;

  localparam int unsigned NUM_INST = 9;

  localparam inst_cfg_t TINY = '{
      depth: 2,
      banks: 1,
      rows: 2,
      colmux: 1,
      width: 1,
      read_lat: 3,
      ecc: 0,
      byte_write: 0,
      spare_rows: 0,
      spare_cols: 0,
      weight: 1,
      col_map: col_map_identity(),
      bit_map: bit_map_identity()
  };

  localparam inst_cfg_t INST[NUM_INST] = '{default: TINY};

  /* verilator lint_on UNUSEDPARAM */

endpackage
