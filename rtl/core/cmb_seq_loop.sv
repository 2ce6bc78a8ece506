// Loop stack, background descriptor and LFSR of the sequencer.
module cmb_seq_loop
  import cmb_pkg::*;
#(
    localparam int unsigned DEPTH_CNT_W = $clog2(LOOP_DEPTH + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run_init,    // empty stack, seed the LFSR
    input  logic                       i_group_init,  // same for every group
    input  logic                       i_exec,
    input  opcode_e                    i_opcode,
    input  logic     [    INSTR_W-1:0] i_instr,
    input  logic     [       PC_W-1:0] i_pc,
    input  pattern_e                   i_first_pat,
    output logic     [DEPTH_CNT_W-1:0] o_depth,
    output logic                       o_full,
    output logic                       o_top_bg,      // top frame is a background loop
    output logic                       o_top_rep,     // top frame is a repeat loop
    output logic                       o_more,        // top frame has another iteration
    output logic     [         PC_W:0] o_body_pc,
    output bg_t                        o_bg,
    output logic     [     ITER_W-1:0] o_iter
);

  localparam int unsigned SLOT_IDX_W = $clog2(LOOP_DEPTH);

  typedef struct packed {
    logic                    is_bg;
    logic [PC_W:0]           body_pc;
    logic [REPEAT_W-1:0]     count;          // repeat iterations left
    logic [NUM_PATTERNS-1:0] pat_mask;
    logic [WALK_W-1:0]       walk_last;
    pattern_e                saved_pattern;  // background outside this loop
    logic [WALK_W-1:0]       saved_walk;
    logic [ITER_W-1:0]       saved_iter;
  } frame_t;

  // STATE
  frame_t                      frame_r      [LOOP_DEPTH];
  logic     [ DEPTH_CNT_W-1:0] depth_r;
  pattern_e                    pattern_r;
  logic     [      WALK_W-1:0] walk_r;
  logic     [      ITER_W-1:0] iter_r;
  logic     [      LFSR_W-1:0] lfsr_r;

  // TOP FRAME
  logic     [  SLOT_IDX_W-1:0] top_idx;
  logic     [  SLOT_IDX_W-1:0] push_idx;
  frame_t                      top;
  logic                        empty;
  logic                        walking;
  logic                        walk_more;
  logic     [NUM_PATTERNS-1:0] later_mask;
  logic                        pattern_more;
  pattern_e                    next_pattern;

  assign push_idx = depth_r[SLOT_IDX_W-1:0];
  assign top_idx  = push_idx - 1'b1;
  assign top      = frame_r[top_idx];
  assign empty    = (depth_r == '0);

  always_comb begin
    walking      = (pattern_r == PAT_WALK_ONES) || (pattern_r == PAT_WALK_ZEROS);
    walk_more    = walking && (walk_r != top.walk_last);
    later_mask   = top.pat_mask & ~((NUM_PATTERNS'(2) << pattern_r) - 1'b1);
    pattern_more = (later_mask != '0);

    next_pattern = PAT_SOLID;
    for (int p = NUM_PATTERNS - 1; p >= 0; p--) begin
      if (later_mask[p]) begin
        next_pattern = pattern_e'(p);
      end
    end
  end

  assign o_depth   = depth_r;
  assign o_full    = (depth_r == DEPTH_CNT_W'(LOOP_DEPTH));
  assign o_top_bg  = !empty && top.is_bg;
  assign o_top_rep = !empty && !top.is_bg;
  assign o_more    = top.is_bg ? (walk_more || pattern_more) : (top.count != '0);
  assign o_body_pc = top.body_pc;

  // LFSR STEP
  logic [LFSR_W-1:0] lfsr_next;

  assign lfsr_next = {lfsr_r[LFSR_W-2:0], 1'b0} ^ (lfsr_r[LFSR_W-1] ? LFSR_TAPS : '0);

  // PUSH FRAME
  // Each view of the instruction reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */
  bg_instr_t  as_bg;
  rep_instr_t as_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  frame_t     push_frame;

  always_comb begin
    as_bg                    = bg_instr_t'(i_instr);
    as_rep                   = rep_instr_t'(i_instr);
    push_frame               = '0;
    push_frame.is_bg         = (i_opcode == OPC_BG_BEGIN);
    push_frame.body_pc       = {1'b0, i_pc} + 1'b1;
    push_frame.count         = as_rep.count;
    push_frame.pat_mask      = as_bg.pat_mask;
    push_frame.walk_last     = as_bg.walk_last;
    push_frame.saved_pattern = pattern_r;
    push_frame.saved_walk    = walk_r;
    push_frame.saved_iter    = iter_r;
  end

  // EXECUTE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depth_r   <= '0;
      pattern_r <= PAT_SOLID;
      walk_r    <= '0;
      iter_r    <= '0;
      lfsr_r    <= LFSR_SEED;
    end else if (i_run_init || i_group_init) begin
      depth_r   <= '0;
      pattern_r <= PAT_SOLID;
      walk_r    <= '0;
      iter_r    <= '0;
      lfsr_r    <= LFSR_SEED;
    end else if (i_exec) begin
      unique case (i_opcode)
        OPC_BG_BEGIN: begin
          depth_r   <= depth_r + 1'b1;
          pattern_r <= i_first_pat;
          walk_r    <= '0;
          iter_r    <= '0;
        end
        OPC_REP_BEGIN: begin
          depth_r <= depth_r + 1'b1;
        end
        OPC_BG_END: begin
          lfsr_r <= lfsr_next;
          if (walk_more) begin
            walk_r <= walk_r + 1'b1;
            iter_r <= iter_r + 1'b1;
          end else if (pattern_more) begin
            pattern_r <= next_pattern;
            walk_r    <= '0;
            iter_r    <= iter_r + 1'b1;
          end else begin
            depth_r   <= depth_r - 1'b1;
            pattern_r <= top.saved_pattern;
            walk_r    <= top.saved_walk;
            iter_r    <= top.saved_iter;
          end
        end
        OPC_REP_END: begin
          if (top.count == '0) begin
            depth_r <= depth_r - 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // The depth register alone says which frames are live. The frames are reset
  // as well, because the top frame feeds the loop outputs while the stack is
  // empty, and an unknown frame there leaves the netlist's run state unknown.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned slot = 0; slot < LOOP_DEPTH; slot++) begin
        frame_r[slot] <= '0;
      end
    end else if (i_exec && (i_opcode == OPC_BG_BEGIN || i_opcode == OPC_REP_BEGIN)) begin
      frame_r[push_idx] <= push_frame;
    end else if (i_exec && i_opcode == OPC_REP_END && top.count != '0) begin
      frame_r[top_idx].count <= top.count - 1'b1;
    end
  end

  assign o_bg   = '{pattern: pattern_r, walk: walk_r, lfsr: lfsr_r};
  assign o_iter = iter_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_depth_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) depth_r <= DEPTH_CNT_W'(LOOP_DEPTH))
  else $error("loop stack deeper than %0d", LOOP_DEPTH);

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_exec && (i_opcode == OPC_BG_BEGIN || i_opcode == OPC_REP_BEGIN) |-> !o_full)
  else $error("push onto a full loop stack");

  a_bg_end_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_exec && i_opcode == OPC_BG_END |-> o_top_bg)
  else $error("BG_END without a background frame on top");

  a_rep_end_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_exec && i_opcode == OPC_REP_END |-> o_top_rep)
  else $error("REP_END without a repeat frame on top");

  a_lfsr_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lfsr_r != '0)
  else $error("LFSR reached zero");
`endif

endmodule
