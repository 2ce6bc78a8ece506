// Instance count of the fail collector proof, three instances and no table.
package cmb_cfg_pkg;

  localparam int unsigned NUM_INST = 3;

endpackage
