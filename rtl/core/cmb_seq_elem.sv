// Element engine of the sequencer, one operation slot per cycle.
module cmb_seq_elem
  import cmb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_kill,    // abort, drop the element
    input  logic                   i_step,    // not held
    input  logic                   i_load,    // start the decoded element
    input  logic  [   INSTR_W-1:0] i_instr,
    input  logic  [      PC_W-1:0] i_pc,
    input  logic  [ADDR_W_MAX-1:0] i_len_m1,  // element length minus one
    input  bg_t                    i_bg,
    input  logic  [    ITER_W-1:0] i_iter,
    output logic                   o_active,
    output logic                   o_last,    // last slot of the element this cycle
    output slot_t                  o_slot
);

  // ELEMENT REGISTERS
  logic                         active_r;
  // Opcode and reserved bits of the held element are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  elem_instr_t                  elem_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      PC_W-1:0] pc_r;
  logic        [ADDR_W_MAX-1:0] addr_left_r;
  logic                         addr_last_r;
  logic        [  OP_IDX_W-1:0] op_idx_r;
  logic        [  HAMMER_W-1:0] rep_left_r;
  logic                         first_r;

  // CURRENT SLOT
  op_t                          op;
  logic                         rep_last;
  logic                         op_last;
  logic                         advance;

  assign op       = elem_r.ops[op_idx_r];
  assign rep_last = (op.kind != OP_WRITE) || (rep_left_r == '0);
  assign op_last  = (op_idx_r == elem_r.last_op);
  assign advance  = rep_last && op_last;
  assign o_last   = advance && addr_last_r;
  assign o_active = active_r;

  always_comb begin
    o_slot         = SLOT_IDLE;
    o_slot.kind    = op.kind;
    o_slot.pol     = op.pol;
    o_slot.first   = first_r;
    o_slot.advance = advance;
    o_slot.dir     = elem_r.dir;
    o_slot.order   = elem_r.order;
    o_slot.mode    = elem_r.mode;
    o_slot.pow_bit = elem_r.pow_bit;
    o_slot.bg      = i_bg;
    o_slot.tag     = '{pc: pc_r, op: op_idx_r, iter: i_iter};
  end

  // CONTROL
  elem_instr_t load_elem;

  assign load_elem = elem_instr_t'(i_instr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      addr_left_r <= '0;
      addr_last_r <= 1'b0;
      op_idx_r    <= '0;
      rep_left_r  <= '0;
      first_r     <= 1'b0;
    end else if (i_kill) begin
      active_r <= 1'b0;
    end else if (i_load) begin
      active_r    <= 1'b1;
      addr_left_r <= i_len_m1;
      addr_last_r <= (i_len_m1 == '0);
      op_idx_r    <= '0;
      rep_left_r  <= load_elem.hammer;
      first_r     <= 1'b1;
    end else if (i_step && active_r) begin
      first_r <= 1'b0;
      if (!rep_last) begin
        rep_left_r <= rep_left_r - 1'b1;
      end else begin
        rep_left_r <= elem_r.hammer;
        op_idx_r   <= op_last ? '0 : op_idx_r + 1'b1;
      end
      if (advance) begin
        addr_left_r <= addr_left_r - 1'b1;
        addr_last_r <= (addr_left_r == ADDR_W_MAX'(1));
        if (addr_last_r) begin
          active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      elem_r <= load_elem;
      pc_r   <= i_pc;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> !active_r || (i_step && o_last))
  else $error("element loaded over a running element");

  a_op_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> op_idx_r <= elem_r.last_op)
  else $error("operation index past the last operation");

  a_first_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && i_step && !i_kill && !i_load |=> !first_r)
  else $error("first flag on more than one slot");
`endif

endmodule
