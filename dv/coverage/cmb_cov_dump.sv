// Writes the coverage counts of every harness model when it finishes.
module cmb_cov_dump;

  import "DPI-C" context function void cmb_cov_write();
  import "DPI-C" context function void cmb_cov_zero();

  // Counts from before the end of the first reset are dropped, because the
  // flops run from random values until then. A branch that only the reset
  // itself takes is counted again at any later reset.
  logic reset_seen;
  logic reset_done;

  initial begin
    reset_seen = 1'b0;
    reset_done = 1'b0;
  end

  always @(posedge cmb_tb_top.i_clk) begin
    if (!cmb_tb_top.i_rst_n || !cmb_tb_top.i_por_n) begin
      reset_seen <= 1'b1;
    end else if (reset_seen && !reset_done) begin
      reset_done <= 1'b1;
      cmb_cov_zero();
    end
  end

  final cmb_cov_write();

endmodule

bind cmb_tb_top cmb_cov_dump u_cov_dump ();
