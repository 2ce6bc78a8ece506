// Repair results, repair chain and retest hand-over.
module cmb_repair_ctrl
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers 0x060 to 0x07F and 0x200 to 0x27F
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // run state
    input logic                i_run_busy,
    input logic                i_fuse_busy,
    input logic                i_pass_start,  // a pass starts, verdicts of that pass return to not run
    input logic                i_retest_pass, // with i_pass_start: the pass is the retest pass
    input logic [NUM_INST-1:0] i_inst_sel,    // selection of the run
    input logic                i_pass_end,    // test pass of a retest run has drained
    output logic               o_retest_go,   // capture and update done, retest pass may start

    // analysis results, one per instance
    input logic         [NUM_INST-1:0] i_ra_valid,
    input logic         [NUM_INST-1:0] i_ra_busy,
    input ra_verdict_e  [NUM_INST-1:0] i_ra_verdict,
    input repair_word_t [NUM_INST-1:0] i_ra_word,
    output logic                       o_ra_valid,  // RA_STATUS.valid

    // applied repair in the wrappers, loaded from the segments on update
    input  repair_word_t [NUM_INST-1:0] i_applied,
    output logic                        o_update,
    output repair_word_t [NUM_INST-1:0] o_segment,
    output logic                        o_chain_busy,

    // fuse controller access to the segments
    input logic                i_fuse_seg_clear,  // every segment to 0
    input logic                i_fuse_seg_write,  // segment i_fuse_seg_inst takes i_fuse_seg_word
    input logic [  INST_W-1:0] i_fuse_seg_inst,
    input repair_word_t        i_fuse_seg_word,
    input logic                i_fuse_update,     // apply every segment

    // PROGRAM source
    output logic         [NUM_INST-1:0] o_prog_qualify,
    input  logic         [  INST_W-1:0] i_prog_inst,
    output repair_word_t                o_prog_word
);

  // Placeholder until the chain is built: nothing mapped, nothing applied.
  assign o_reg_rsp      = REG_RSP_NONE;
  assign o_retest_go    = i_pass_end;
  assign o_ra_valid     = 1'b0;
  assign o_update       = 1'b0;
  assign o_segment      = '0;
  assign o_chain_busy   = 1'b0;
  assign o_prog_qualify = '0;
  assign o_prog_word    = '0;

  logic unused;
  assign unused = ^{
    i_clk, i_rst_n, i_reg_req, i_run_busy, i_fuse_busy, i_pass_start, i_retest_pass, i_inst_sel,
    i_ra_valid, i_ra_busy, i_ra_verdict, i_ra_word, i_applied, i_fuse_seg_clear,
    i_fuse_seg_write, i_fuse_seg_inst, i_fuse_seg_word, i_fuse_update, i_prog_inst
  };

endmodule
