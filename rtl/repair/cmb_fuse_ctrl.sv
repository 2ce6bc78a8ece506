// Fuse controller: image walk and load, append-only programming, recovery and raw reads.
module cmb_fuse_ctrl
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,  // core reset, i_por_n included
    input logic i_por_n,  // power-on reset alone, synchronized

    // registers 0x0C0 to 0x0DF
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // block state
    input  logic i_run_busy,
    input  logic i_chain_busy,
    input  logic i_ra_valid,
    input  logic i_chain_update,  // an UPDATE from the chain commands
    output logic o_busy,          // FUSE_STATUS.busy
    output logic o_irq,           // one cycle: a command or the power-on load ended
    output logic o_repair_valid,

    // fuse macro
    output logic [FUSE_ADDR_W-1:0] o_fuse_addr,
    output logic                   o_fuse_sense,
    input  logic [FUSE_WORD_W-1:0] i_fuse_rdata,
    output logic                   o_fuse_pgm,
    output logic [ FUSE_BIT_W-1:0] o_fuse_bit,

    // repair segments
    output logic         o_seg_clear,
    output logic         o_seg_write,
    output logic [INST_W-1:0] o_seg_inst,
    output repair_word_t o_seg_word,
    output logic         o_update,

    // PROGRAM source
    input  logic         [NUM_INST-1:0] i_prog_qualify,
    output logic         [  INST_W-1:0] o_prog_inst,
    input  repair_word_t                i_prog_word
);

  // Placeholder until the controller is built: repair-valid follows the
  // power-on reset, as in a build without the repair option.
  assign o_reg_rsp      = REG_RSP_NONE;
  assign o_busy         = 1'b0;
  assign o_irq          = 1'b0;
  assign o_repair_valid = i_por_n;
  assign o_fuse_addr    = '0;
  assign o_fuse_sense   = 1'b0;
  assign o_fuse_pgm     = 1'b0;
  assign o_fuse_bit     = '0;
  assign o_seg_clear    = 1'b0;
  assign o_seg_write    = 1'b0;
  assign o_seg_inst     = '0;
  assign o_seg_word     = '0;
  assign o_update       = 1'b0;
  assign o_prog_inst    = '0;

  logic unused;
  assign unused = ^{
    i_clk, i_rst_n, i_reg_req, i_run_busy, i_chain_busy, i_ra_valid, i_chain_update,
    i_fuse_rdata, i_prog_qualify, i_prog_word
  };

endmodule
