// Harness top of the pnr build: the layout top with its fakeram models.
module cmb_tb_top
  import cmb_pkg::*;
#(
    localparam bit HAS_REPAIR = cmb_cfg_pkg::HAS_REPAIR,
    localparam bit HAS_DIAG = cmb_cfg_pkg::HAS_DIAG,
    localparam bit HAS_ROM = cmb_cfg_pkg::HAS_ROM,
    localparam bit HAS_APB = cmb_cfg_pkg::HAS_APB,
    localparam bit HAS_TRANSPARENT = cmb_cfg_pkg::HAS_TRANSPARENT,
    localparam int unsigned N = cmb_cfg_pkg::NUM_INST,
    localparam int unsigned R = cmb_cfg_pkg::NUM_ROM
) (
    `include "cmb_tb_ports.svh"
);

  // MEMORY AND ROM SIDE
  // The macros sit inside the layout top, so the harness memories see no
  // traffic and their read data is not used. The build has no ROM.
  assign o_mem_ce = '0;
  assign o_mem_we = '0;
  assign o_mem_addr = '0;
  assign o_mem_wdata = '0;
  assign o_mem_wmask = '0;
  assign o_mem_ecc_bypass = '0;
  assign o_mem_repair = '0;
  assign o_rom_ce = '0;
  assign o_rom_addr = '0;
  assign o_rom_test_mode = '0;
  assign o_fn_rom_rdata = '0;

  // Inputs of the harness that the layout top does not have
  logic unused_inputs;

  assign unused_inputs = ^{i_mem_rdata, i_fn_wmask, i_rom_rdata, i_fn_rom_ce, i_fn_rom_addr};

  cmb_pnr_top u_pnr (
      `include "cmb_pnr_top_ports.svh"
  );

  // BUILD FACTS FOR THE HARNESS
  `include "cmb_tb_exports.svh"

endmodule
