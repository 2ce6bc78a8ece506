// Testbench top that wraps the block and exports the build's shapes to C++.
module cmb_tb_top
  import cmb_pkg::*;
#(
    parameter bit HAS_REPAIR = cmb_cfg_pkg::HAS_REPAIR,
    parameter bit HAS_DIAG = cmb_cfg_pkg::HAS_DIAG,
    parameter bit HAS_ROM = cmb_cfg_pkg::HAS_ROM,
    parameter bit HAS_APB = cmb_cfg_pkg::HAS_APB,
    parameter bit HAS_TRANSPARENT = cmb_cfg_pkg::HAS_TRANSPARENT,
    localparam int unsigned N = cmb_cfg_pkg::NUM_INST,
    localparam int unsigned R = cmb_cfg_pkg::NUM_ROM
) (
    `include "cmb_tb_ports.svh"
);

  cmb_top #(
      .HAS_REPAIR     (HAS_REPAIR),
      .HAS_DIAG       (HAS_DIAG),
      .HAS_ROM        (HAS_ROM),
      .HAS_APB        (HAS_APB),
      .HAS_TRANSPARENT(HAS_TRANSPARENT)
  ) u_top (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_por_n         (i_por_n),
      .i_tck           (i_tck),
      .i_tms           (i_tms),
      .i_tdi           (i_tdi),
      .i_trst_n        (i_trst_n),
      .o_tdo           (o_tdo),
      .o_tdo_en        (o_tdo_en),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .o_busy          (o_busy),
      .o_done          (o_done),
      .o_fail          (o_fail),
      .o_repair_valid  (o_repair_valid),
      .o_fuse_addr     (o_fuse_addr),
      .o_fuse_sense    (o_fuse_sense),
      .i_fuse_rdata    (i_fuse_rdata),
      .o_fuse_pgm      (o_fuse_pgm),
      .o_fuse_bit      (o_fuse_bit),
      .o_mem_ce        (o_mem_ce),
      .o_mem_we        (o_mem_we),
      .o_mem_addr      (o_mem_addr),
      .o_mem_wdata     (o_mem_wdata),
      .o_mem_wmask     (o_mem_wmask),
      .o_mem_ecc_bypass(o_mem_ecc_bypass),
      .i_mem_rdata     (i_mem_rdata),
      .o_mem_repair    (o_mem_repair),
      .o_test_mode     (o_test_mode),
      .i_fn_ce         (i_fn_ce),
      .i_fn_we         (i_fn_we),
      .i_fn_addr       (i_fn_addr),
      .i_fn_wdata      (i_fn_wdata),
      .i_fn_wmask      (i_fn_wmask),
      .o_fn_rdata      (o_fn_rdata),
      .o_rom_ce        (o_rom_ce),
      .o_rom_addr      (o_rom_addr),
      .i_rom_rdata     (i_rom_rdata),
      .o_rom_test_mode (o_rom_test_mode),
      .i_fn_rom_ce     (i_fn_rom_ce),
      .i_fn_rom_addr   (i_fn_rom_addr),
      .o_fn_rom_rdata  (o_fn_rom_rdata)
  );

  // BUILD FACTS FOR THE HARNESS
  `include "cmb_tb_exports.svh"

endmodule
