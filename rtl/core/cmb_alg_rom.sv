// Built-in algorithm table of the sequencer, read with one cycle of latency.
module cmb_alg_rom
  import cmb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_ce,
    input  logic         [   PC_W-1:0] i_addr,
    input  builtin_alg_e               i_alg,
    output logic         [INSTR_W-1:0] o_rdata,
    output logic         [   PC_W-1:0] o_alg_start,
    output logic         [   PC_W-1:0] o_last_pc
);

  // ALGORITHM ENTRY POINTS
  localparam logic [PC_W-1:0] PC_MARCH_CM = 6'd0;
  localparam logic [PC_W-1:0] PC_MARCH_RAW = 6'd7;
  localparam logic [PC_W-1:0] PC_CHECKER = 6'd14;
  localparam logic [PC_W-1:0] PC_ADDR_DEC = 6'd21;
  localparam logic [PC_W-1:0] PC_LAST = 6'd54;
  localparam logic [PC_W-1:0] PC_TRANS_MARCH_CM = 6'd1;  // March C- without its first element
  // Reserved algorithms start past the table, so their first fetch reports error 4.
  localparam logic [PC_W-1:0] PC_RESERVED = PC_LAST + 1'b1;

  localparam logic UP = 1'b0;
  localparam logic DOWN = 1'b1;

  localparam op_t W0 = '{kind: OP_WRITE, pol: 1'b0};
  localparam op_t W1 = '{kind: OP_WRITE, pol: 1'b1};
  localparam op_t R0 = '{kind: OP_READ, pol: 1'b0};
  localparam op_t R1 = '{kind: OP_READ, pol: 1'b1};
  localparam op_t UNUSED = '0;

  // ENCODERS
  function automatic logic [INSTR_W-1:0] element(
      input logic dir, input addr_mode_e mode, input logic [3:0] pow_bit,
      input logic [OP_IDX_W-1:0] last_op, input op_t o0, input op_t o1 = UNUSED,
      input op_t o2 = UNUSED, input op_t o3 = UNUSED, input op_t o4 = UNUSED,
      input op_t o5 = UNUSED);
    elem_instr_t instr;
    instr         = '0;
    instr.opcode  = OPC_ELEMENT;
    instr.dir     = dir;
    instr.order   = 1'b0;
    instr.mode    = mode;
    instr.pow_bit = pow_bit;
    instr.last_op = last_op;
    instr.hammer  = '0;
    instr.ops[0]  = o0;
    instr.ops[1]  = o1;
    instr.ops[2]  = o2;
    instr.ops[3]  = o3;
    instr.ops[4]  = o4;
    instr.ops[5]  = o5;
    instr.ops[6]  = UNUSED;
    instr.ops[7]  = UNUSED;
    return instr;
  endfunction

  function automatic logic [INSTR_W-1:0] pow_up(input logic [3:0] bit_idx);
    return element(UP, AM_POW2, bit_idx, 3'd1, R0, W1);
  endfunction

  function automatic logic [INSTR_W-1:0] pow_down(input logic [3:0] bit_idx);
    return element(DOWN, AM_POW2, bit_idx, 3'd1, R1, W0);
  endfunction

  function automatic logic [INSTR_W-1:0] bg_begin(input pattern_e pattern);
    bg_instr_t instr;
    instr                   = '0;
    instr.opcode            = OPC_BG_BEGIN;
    instr.pat_mask[pattern] = 1'b1;
    return instr;
  endfunction

  localparam logic [INSTR_W-1:0] END_WORD = {OPC_END, 44'd0};
  localparam logic [INSTR_W-1:0] BG_END_WORD = {OPC_BG_END, 44'd0};

  // TABLE
  logic [INSTR_W-1:0] word;

  always_comb begin
    unique case (i_addr)
      // March C-
      6'd0: word = element(UP, AM_LINEAR, 4'd0, 3'd0, W0);
      6'd1: word = element(UP, AM_LINEAR, 4'd0, 3'd1, R0, W1);
      6'd2: word = element(UP, AM_LINEAR, 4'd0, 3'd1, R1, W0);
      6'd3: word = element(DOWN, AM_LINEAR, 4'd0, 3'd1, R0, W1);
      6'd4: word = element(DOWN, AM_LINEAR, 4'd0, 3'd1, R1, W0);
      6'd5: word = element(UP, AM_LINEAR, 4'd0, 3'd0, R0);
      6'd6: word = END_WORD;

      // March RAW
      6'd7:  word = element(UP, AM_LINEAR, 4'd0, 3'd0, W0);
      6'd8:  word = element(UP, AM_LINEAR, 4'd0, 3'd5, R0, W0, R0, R0, W1, R1);
      6'd9:  word = element(UP, AM_LINEAR, 4'd0, 3'd5, R1, W1, R1, R1, W0, R0);
      6'd10: word = element(DOWN, AM_LINEAR, 4'd0, 3'd5, R0, W0, R0, R0, W1, R1);
      6'd11: word = element(DOWN, AM_LINEAR, 4'd0, 3'd5, R1, W1, R1, R1, W0, R0);
      6'd12: word = element(UP, AM_LINEAR, 4'd0, 3'd0, R0);
      6'd13: word = END_WORD;

      // Checkerboard
      6'd14: word = bg_begin(PAT_CHECKER);
      6'd15: word = element(UP, AM_LINEAR, 4'd0, 3'd0, W0);
      6'd16: word = element(UP, AM_LINEAR, 4'd0, 3'd0, R0);
      6'd17: word = element(UP, AM_LINEAR, 4'd0, 3'd0, W1);
      6'd18: word = element(UP, AM_LINEAR, 4'd0, 3'd0, R1);
      6'd19: word = BG_END_WORD;
      6'd20: word = END_WORD;

      // Address decoder, one up and one down pass per address bit
      6'd21: word = element(UP, AM_LINEAR, 4'd0, 3'd0, W0);
      6'd22: word = pow_up(4'd0);
      6'd23: word = pow_down(4'd0);
      6'd24: word = pow_up(4'd1);
      6'd25: word = pow_down(4'd1);
      6'd26: word = pow_up(4'd2);
      6'd27: word = pow_down(4'd2);
      6'd28: word = pow_up(4'd3);
      6'd29: word = pow_down(4'd3);
      6'd30: word = pow_up(4'd4);
      6'd31: word = pow_down(4'd4);
      6'd32: word = pow_up(4'd5);
      6'd33: word = pow_down(4'd5);
      6'd34: word = pow_up(4'd6);
      6'd35: word = pow_down(4'd6);
      6'd36: word = pow_up(4'd7);
      6'd37: word = pow_down(4'd7);
      6'd38: word = pow_up(4'd8);
      6'd39: word = pow_down(4'd8);
      6'd40: word = pow_up(4'd9);
      6'd41: word = pow_down(4'd9);
      6'd42: word = pow_up(4'd10);
      6'd43: word = pow_down(4'd10);
      6'd44: word = pow_up(4'd11);
      6'd45: word = pow_down(4'd11);
      6'd46: word = pow_up(4'd12);
      6'd47: word = pow_down(4'd12);
      6'd48: word = pow_up(4'd13);
      6'd49: word = pow_down(4'd13);
      6'd50: word = pow_up(4'd14);
      6'd51: word = pow_down(4'd14);
      6'd52: word = pow_up(4'd15);
      6'd53: word = pow_down(4'd15);
      6'd54: word = END_WORD;

      default: word = END_WORD;
    endcase
  end

  // READ REGISTER
  logic [INSTR_W-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      rdata_r <= word;
    end
  end

  assign o_rdata = rdata_r;

  // ENTRY POINT
  always_comb begin
    unique case (i_alg)
      ALG_MARCH_CM: o_alg_start = PC_MARCH_CM;
      ALG_MARCH_RAW: o_alg_start = PC_MARCH_RAW;
      ALG_CHECKER: o_alg_start = PC_CHECKER;
      ALG_ADDR_DEC: o_alg_start = PC_ADDR_DEC;
      ALG_TRANS_MARCH_CM: o_alg_start = PC_TRANS_MARCH_CM;
      default: o_alg_start = PC_RESERVED;
    endcase
  end

  assign o_last_pc = PC_LAST;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_in_table :
  assert property (@(posedge i_clk) i_ce |-> (i_addr <= PC_LAST))
  else $error("cmb_alg_rom read past the last entry");
`endif

endmodule
