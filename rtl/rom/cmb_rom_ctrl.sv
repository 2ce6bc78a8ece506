// ROM signature test: ROM wrappers, MISRs and the ROM registers.
module cmb_rom_ctrl
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_ROM = cmb_cfg_pkg::NUM_ROM
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers 0x0E0 to 0x0FF
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // run state
    input  logic                  i_run_busy,
    input  logic                  i_rom_run,     // a ROM run is in progress
    input  logic                  i_run_start,   // START of any run accepted
    input  logic                  i_done_pulse,  // the run ends
    input  slot_t                 i_slot,        // root slot, before the fabric
    output logic                  o_sel_empty,   // ROM_SEL is 0
    output logic  [  DEPTH_W-1:0] o_sweep_len,   // largest depth among the selected ROMs
    output logic                  o_mismatch,    // a swept ROM differs, valid with i_done_pulse

    // ROM ports
    output logic [NUM_ROM-1:0]                 o_rom_ce,
    output logic [NUM_ROM-1:0][ADDR_W_MAX-1:0] o_rom_addr,
    input  logic [NUM_ROM-1:0][DATA_W_MAX-1:0] i_rom_rdata,
    output logic [NUM_ROM-1:0]                 o_rom_test_mode,
    input  logic [NUM_ROM-1:0]                 i_fn_rom_ce,
    input  logic [NUM_ROM-1:0][ADDR_W_MAX-1:0] i_fn_rom_addr,
    output logic [NUM_ROM-1:0][DATA_W_MAX-1:0] o_fn_rom_rdata
);

  // Placeholder until the ROM test is built: ports functional, nothing mapped.
  assign o_reg_rsp       = REG_RSP_NONE;
  assign o_sel_empty     = 1'b1;
  assign o_sweep_len     = '0;
  assign o_mismatch      = 1'b0;
  assign o_rom_ce        = i_fn_rom_ce;
  assign o_rom_addr      = i_fn_rom_addr;
  assign o_rom_test_mode = '0;
  assign o_fn_rom_rdata  = i_rom_rdata;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_reg_req, i_run_busy, i_rom_run, i_run_start, i_done_pulse, i_slot};

endmodule
