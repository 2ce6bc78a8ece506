// Fail collector: vector FIFO, 16-record log, overflow counter, stop and resume.
module cmb_collector
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    // run control
    input logic      i_pass_start,  // START accepted or retest pass begins, log and counters clear
    input logic      i_abort,       // accepted ABORT while busy
    input logic      i_resume,      // accepted RESUME
    input mode_reg_t i_mode,

    // fail vectors from the return tree, and the tag of their slot from wrapper 0
    input logic [NUM_INST-1:0] i_fail_vec,
    input tag_t                i_cmp_tag,
    input bg_t                 i_cmp_bg,

    // wrapper fail FIFOs
    output logic        [NUM_INST-1:0] o_fifo_pop,
    input  fail_entry_t [NUM_INST-1:0] i_fifo_entry,

    // flow control and status
    output logic o_hold,     // straight to the sequencer's hold, no return tree
    output logic o_idle,     // nothing pending anywhere in fail capture
    output logic o_stopped,  // STATUS.stopped

    // registers 0x040 to 0x05F and 0x100 to 0x1FF
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp
);

  // Placeholder until the collector is built: nothing held, nothing mapped.
  assign o_fifo_pop = '0;
  assign o_hold     = 1'b0;
  assign o_idle     = 1'b1;
  assign o_stopped  = 1'b0;
  assign o_reg_rsp  = REG_RSP_NONE;

  logic unused;
  assign unused = ^{
    i_clk, i_rst_n, i_pass_start, i_abort, i_resume, i_mode, i_fail_vec, i_cmp_tag, i_cmp_bg,
    i_fifo_entry, i_reg_req
  };

endmodule
