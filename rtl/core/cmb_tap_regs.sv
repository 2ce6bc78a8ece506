// TAP data registers: IDCODE, BYPASS and the register access command.
module cmb_tap_regs
  import cmb_pkg::*;
#(
    parameter logic [31:0] IDCODE = IDCODE_RESET
) (
    input  logic                         i_tck,
    input  logic                         i_rst_n,
    input  logic                         i_tdi,
    input  logic        [      IR_W-1:0] i_ir,
    input  logic                         i_capture_dr,
    input  logic                         i_shift_dr,
    input  logic                         i_update_dr,
    input  regacc_rsp_t                  i_rsp,
    output logic                         o_dr_tdo,
    output logic                         o_cmd_valid,
    output logic                         o_cmd_write,
    output logic        [REG_ADDR_W-1:0] o_cmd_addr,
    output logic        [REG_DATA_W-1:0] o_cmd_wdata
);

  localparam int unsigned IDCODE_W = 32;

  logic        [REGACC_DR_W-1:0] dr_shift_r;
  logic        [REGACC_DR_W-1:0] dr_shift_nxt;
  regacc_cmd_t                   cmd;

  // CAPTURE AND SHIFT
  always_comb begin
    dr_shift_nxt = dr_shift_r;
    if (i_capture_dr) begin
      dr_shift_nxt = '0;
      if (i_ir == IR_IDCODE) begin
        dr_shift_nxt[IDCODE_W-1:0] = IDCODE;
      end else if (i_ir == IR_REGACC) begin
        dr_shift_nxt = i_rsp;
      end
    end else if (i_shift_dr) begin
      dr_shift_nxt = '0;
      if (i_ir == IR_IDCODE) begin
        dr_shift_nxt[IDCODE_W-1:0] = {i_tdi, dr_shift_r[IDCODE_W-1:1]};
      end else if (i_ir == IR_REGACC) begin
        dr_shift_nxt = {i_tdi, dr_shift_r[REGACC_DR_W-1:1]};
      end else begin
        dr_shift_nxt[0] = i_tdi;
      end
    end
  end

  always_ff @(posedge i_tck) begin
    if (!i_rst_n) begin
      dr_shift_r <= '0;
    end else begin
      dr_shift_r <= dr_shift_nxt;
    end
  end

  // UPDATE
  assign cmd         = dr_shift_r;
  assign o_cmd_write = cmd.write;
  assign o_cmd_addr  = cmd.addr;
  assign o_cmd_wdata = cmd.wdata;
  assign o_cmd_valid = i_update_dr && (i_ir == IR_REGACC) && cmd.valid;
  assign o_dr_tdo    = dr_shift_r[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_idcode_lsb :
  assert property (@(posedge i_tck) disable iff (!i_rst_n)
    i_capture_dr && (i_ir == IR_IDCODE) |=> dr_shift_r[0])
  else $error("IDCODE captured with LSB 0");

  a_dr_strobes :
  assert property (@(posedge i_tck) disable iff (!i_rst_n) $onehot0(
      {i_capture_dr, i_shift_dr, i_update_dr}
  ))
  else $error("DR strobes overlap");

  a_rsp_reserved :
  assert property (@(posedge i_tck) disable iff (!i_rst_n)
    i_capture_dr && (i_ir == IR_REGACC) |=> dr_shift_r[REGACC_DR_W-1-:7] == '0)
  else $error("reserved response bits not zero");
`endif

endmodule
