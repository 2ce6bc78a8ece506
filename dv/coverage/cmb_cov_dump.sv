// Writes the coverage counts of every harness model when it finishes.
module cmb_cov_dump;

  import "DPI-C" context function void cmb_cov_write();

  final cmb_cov_write();

endmodule

bind cmb_tb_top cmb_cov_dump u_cov_dump ();
