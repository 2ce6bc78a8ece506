// Fuse controller with flat ports for the C++ bench, which models the macro and the chain.
module cmb_fuse_tb
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // register bus
    input  logic                  i_reg_valid,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [REG_DATA_W-1:0] i_reg_wdata,
    output logic                  o_reg_hit,
    output logic                  o_reg_err,
    output logic [REG_DATA_W-1:0] o_reg_rdata,

    // block state
    input  logic i_run_busy,
    input  logic i_chain_busy,
    input  logic i_ra_valid,
    input  logic i_chain_update,
    output logic o_busy,
    output logic o_irq,
    output logic o_repair_valid,

    // fuse macro
    output logic [FUSE_ADDR_W-1:0] o_fuse_addr,
    output logic                   o_fuse_sense,
    input  logic [FUSE_WORD_W-1:0] i_fuse_rdata,
    output logic                   o_fuse_pgm,
    output logic [ FUSE_BIT_W-1:0] o_fuse_bit,

    // repair chain
    output logic                o_fuse_clear,
    output logic                o_fuse_capture,
    output logic                o_fuse_update,
    output logic                o_fuse_open,
    output logic                o_fuse_go,
    output logic [  INST_W-1:0] o_fuse_target,
    output logic [REPAIR_W-1:0] o_fuse_word,
    output logic                o_fuse_subst,
    input  logic                i_fuse_at,
    input  logic [REPAIR_W-1:0] i_fuse_word,
    output logic                o_fuse_close,
    input  logic                i_fuse_closed,
    input  logic [MAX_INST-1:0] i_prog_qualify,

    // build
    output logic [           7:0] o_num_inst,
    output logic [3*MAX_INST-1:0] o_spare_rows,
    output logic [2*MAX_INST-1:0] o_spare_cols
);

  reg_req_t     reg_req;
  reg_rsp_t     reg_rsp;
  repair_word_t go_word;

  assign reg_req = '{
          valid: i_reg_valid,
          write: i_reg_write,
          addr: i_reg_addr,
          wdata: i_reg_wdata
      };
  assign o_reg_hit = reg_rsp.hit;
  assign o_reg_err = reg_rsp.err;
  assign o_reg_rdata = reg_rsp.rdata;
  assign o_fuse_word = go_word;

  cmb_fuse_ctrl u_fuse_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_por_n       (i_por_n),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .i_run_busy    (i_run_busy),
      .i_chain_busy  (i_chain_busy),
      .i_ra_valid    (i_ra_valid),
      .i_chain_update(i_chain_update),
      .o_busy        (o_busy),
      .o_irq         (o_irq),
      .o_repair_valid(o_repair_valid),
      .o_fuse_addr   (o_fuse_addr),
      .o_fuse_sense  (o_fuse_sense),
      .i_fuse_rdata  (i_fuse_rdata),
      .o_fuse_pgm    (o_fuse_pgm),
      .o_fuse_bit    (o_fuse_bit),
      .o_fuse_clear  (o_fuse_clear),
      .o_fuse_capture(o_fuse_capture),
      .o_fuse_update (o_fuse_update),
      .o_fuse_open   (o_fuse_open),
      .o_fuse_go     (o_fuse_go),
      .o_fuse_target (o_fuse_target),
      .o_fuse_word   (go_word),
      .o_fuse_subst  (o_fuse_subst),
      .i_fuse_at     (i_fuse_at),
      .i_fuse_word   (repair_word_t'(i_fuse_word)),
      .o_fuse_close  (o_fuse_close),
      .i_fuse_closed (i_fuse_closed),
      .i_prog_qualify(i_prog_qualify[NUM_INST-1:0])
  );

  // BUILD
  always_comb begin
    o_num_inst   = 8'(NUM_INST);
    o_spare_rows = '0;
    o_spare_cols = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      o_spare_rows[3*i+:3] = 3'(cmb_cfg_pkg::INST[i].spare_rows);
      o_spare_cols[2*i+:2] = 2'(cmb_cfg_pkg::INST[i].spare_cols);
    end
  end

  logic unused;
  assign unused = ^i_prog_qualify;

endmodule
