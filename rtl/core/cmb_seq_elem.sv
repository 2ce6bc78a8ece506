// Element engine of the sequencer, one operation slot per cycle.
module cmb_seq_elem
  import cmb_pkg::*;
#(
    parameter bit          TRANSPARENT = 1'b1,
    parameter int unsigned GAP         = 4      // turnaround slots before a write in a test pass
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_kill,    // abort, drop the element
    input  logic                    i_step,    // not held
    input  logic                    i_load,    // start the decoded element
    input  logic   [   INSTR_W-1:0] i_instr,
    input  logic   [      PC_W-1:0] i_pc,
    input  logic   [ADDR_W_MAX-1:0] i_len_m1,  // element length minus one
    input  tmode_e                  i_tmode,
    input  bg_t                     i_bg,
    input  logic   [    ITER_W-1:0] i_iter,
    output logic                    o_active,
    output logic                    o_last,    // last slot of the element this cycle
    output slot_t                   o_slot
);

  localparam int unsigned GAP_W = (GAP > 2) ? $clog2(GAP) : 1;

  // ELEMENT REGISTERS
  logic                         active_r;
  // Opcode and reserved bits of the held element are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  elem_instr_t                  elem_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      PC_W-1:0] pc_r;
  tmode_e                       tmode_r;
  logic        [ADDR_W_MAX-1:0] addr_left_r;
  logic                         addr_last_r;
  logic        [  OP_IDX_W-1:0] op_idx_r;
  logic        [  HAMMER_W-1:0] rep_left_r;
  logic                         first_r;
  logic                         gap_r;  // turnaround slots before the current write
  logic        [     GAP_W-1:0] gap_left_r;

  // Issue order, fixed at load
  logic        [  OP_IDX_W-1:0] first_op_r;
  logic        [  OP_IDX_W-1:0] last_op_r;
  logic        [  OP_IDX_W-1:0] next_op_r                                           [MAX_OPS];
  logic        [   MAX_OPS-1:0] next_gap_r;

  // CURRENT SLOT
  op_t                          op;
  logic                         rep_last;
  logic                         op_last;
  logic                         advance;

  assign op       = elem_r.ops[op_idx_r];
  assign rep_last = (op.kind != OP_WRITE) || (rep_left_r == '0);
  assign op_last  = (op_idx_r == last_op_r);
  assign advance  = rep_last && op_last && !gap_r;
  assign o_last   = advance && addr_last_r;
  assign o_active = active_r;

  always_comb begin
    o_slot         = SLOT_IDLE;
    o_slot.tmode   = tmode_r;
    o_slot.kind    = gap_r ? OP_IDLE : op.kind;
    o_slot.pol     = op.pol && !gap_r;
    o_slot.first   = first_r;
    o_slot.advance = advance;
    o_slot.dir     = elem_r.dir;
    o_slot.order   = elem_r.order;
    o_slot.mode    = elem_r.mode;
    o_slot.pow_bit = elem_r.pow_bit;
    o_slot.bg      = i_bg;
    o_slot.tag     = '{pc: pc_r, op: op_idx_r, iter: i_iter};
  end

  // ISSUE ORDER AT LOAD
  // The prediction pass issues only the compare reads. The test pass puts the
  // turnaround before a write whose last access before it was a read, so that
  // the write sees the read's data in every wrapper.
  elem_instr_t                load_elem;
  logic        [ MAX_OPS-1:0] load_issue;
  logic        [ MAX_OPS-1:0] load_gap;
  logic        [OP_IDX_W-1:0] load_first;
  logic        [OP_IDX_W-1:0] load_last;
  logic        [OP_IDX_W-1:0] load_next     [MAX_OPS];
  logic        [ MAX_OPS-1:0] load_next_gap;

  assign load_elem = elem_instr_t'(i_instr);

  always_comb begin
    logic after_read;
    after_read = 1'b0;
    for (int j = 0; j < MAX_OPS; j++) begin
      load_issue[j] = (OP_IDX_W'(j) <= load_elem.last_op);
      load_gap[j]   = 1'b0;
      if (TRANSPARENT && i_tmode == TM_PREDICT) begin
        load_issue[j] = load_issue[j] && (load_elem.ops[j].kind == OP_READ);
      end
      if (TRANSPARENT && i_tmode == TM_TEST) begin
        load_gap[j] = after_read && (load_elem.ops[j].kind == OP_WRITE);
      end
      if (load_elem.ops[j].kind != OP_IDLE) begin
        after_read = (load_elem.ops[j].kind != OP_WRITE);
      end
    end

    load_first = '0;
    load_last  = '0;
    for (int j = MAX_OPS - 1; j >= 0; j--) begin
      if (load_issue[j]) begin
        load_first = OP_IDX_W'(j);
      end
    end
    for (int j = 0; j < MAX_OPS; j++) begin
      if (load_issue[j]) begin
        load_last = OP_IDX_W'(j);
      end
    end

    for (int j = 0; j < MAX_OPS; j++) begin
      load_next[j]     = OP_IDX_W'(j + 1);
      load_next_gap[j] = 1'b0;
      for (int n = MAX_OPS - 1; n > j; n--) begin
        if (load_issue[n]) begin
          load_next[j]     = OP_IDX_W'(n);
          load_next_gap[j] = load_gap[n];
        end
      end
    end
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      addr_left_r <= '0;
      addr_last_r <= 1'b0;
      op_idx_r    <= '0;
      rep_left_r  <= '0;
      first_r     <= 1'b0;
      gap_r       <= 1'b0;
      gap_left_r  <= '0;
    end else if (i_kill) begin
      active_r <= 1'b0;
    end else if (i_load) begin
      active_r    <= 1'b1;
      addr_left_r <= i_len_m1;
      addr_last_r <= (i_len_m1 == '0);
      op_idx_r    <= load_first;
      rep_left_r  <= load_elem.hammer;
      first_r     <= 1'b1;
      gap_r       <= 1'b0;
    end else if (i_step && active_r) begin
      first_r <= 1'b0;
      if (gap_r) begin
        gap_left_r <= gap_left_r - 1'b1;
        gap_r      <= (gap_left_r != '0);
      end else if (!rep_last) begin
        rep_left_r <= rep_left_r - 1'b1;
      end else begin
        rep_left_r <= elem_r.hammer;
        op_idx_r   <= op_last ? first_op_r : next_op_r[op_idx_r];
        gap_r      <= !op_last && next_gap_r[op_idx_r];
        gap_left_r <= GAP_W'(GAP - 1);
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
      elem_r     <= load_elem;
      pc_r       <= i_pc;
      tmode_r    <= TRANSPARENT ? i_tmode : TM_OFF;
      first_op_r <= load_first;
      last_op_r  <= load_last;
      next_op_r  <= load_next;
      next_gap_r <= load_next_gap;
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

  a_load_issues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> load_issue != '0)
  else $error("element loaded with no slot to issue");

  a_predict_reads_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && tmode_r == TM_PREDICT |-> op.kind == OP_READ && !gap_r)
  else $error("prediction pass issues other than a compare read");

  a_gap_in_test_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && gap_r |-> tmode_r == TM_TEST && op.kind == OP_WRITE && !first_r)
  else $error("turnaround outside a test pass write");

  a_gap_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      gap_r
  ) |-> gap_left_r == GAP_W'(GAP - 1))
  else $error("turnaround of other than %0d slots", GAP);
`endif

endmodule
