// Fixed-latency slot broadcast to the wrappers and the fail and hold return trees.
module cmb_fabric
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST   = cmb_cfg_pkg::NUM_INST,
    localparam int unsigned FABRIC_LAT = fabric_levels(NUM_INST)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Broadcast
    input  slot_t                i_slot,
    input  logic  [NUM_INST-1:0] i_grp_mask,
    input  logic                 i_run_active,
    output slot_t [NUM_INST-1:0] o_slot,
    output logic  [NUM_INST-1:0] o_member,

    // Return
    input  logic [NUM_INST-1:0] i_fail_flag,
    input  logic [NUM_INST-1:0] i_hold_req,
    input  logic                i_capture_hold,
    output logic [NUM_INST-1:0] o_fail_vec,
    output logic                o_hold
);

  localparam int unsigned FANOUT = 8;
  localparam int unsigned HOLD_NODES = (NUM_INST + FANOUT - 1) / FANOUT;

  // Nodes on level l of the tree, the last level has one node per wrapper
  function automatic int unsigned level_nodes(input int unsigned level);
    int unsigned span = 1;
    for (int unsigned l = level; l < FABRIC_LAT; l++) span = span * FANOUT;
    return (NUM_INST + span - 1) / span;
  endfunction

  // BROADCAST TREE
  // Every node is one register stage with a fan-out of at most eight. The
  // member bits of a subtree travel alongside its slot, so the member bit and
  // the slot reach a wrapper in the same cycle. The scheduler keeps its group
  // between runs, so the members are gated with the run flag at the root.
  for (genvar l = 1; l <= FABRIC_LAT; l++) begin : g_level
    localparam int unsigned NODES = level_nodes(l);

    slot_t [NODES-1:0] slot_r;
    logic [NUM_INST-1:0] member_r;
    slot_t [NODES-1:0] parent_slot;
    logic [NUM_INST-1:0] parent_member;

    if (l == 1) begin : g_root
      for (genvar j = 0; j < NODES; j++) begin : g_node
        assign parent_slot[j] = i_slot;
      end
      assign parent_member = i_grp_mask & {NUM_INST{i_run_active}};
    end else begin : g_inner
      for (genvar j = 0; j < NODES; j++) begin : g_node
        assign parent_slot[j] = g_level[l-1].slot_r[j/FANOUT];
      end
      assign parent_member = g_level[l-1].member_r;
    end

    // Sibling nodes share their input, so each sits in a kept register to
    // stop synthesis from merging the tree back into one node per level.
    for (genvar j = 0; j < NODES; j++) begin : g_node_reg
      cmb_keep_reg #(
          .WIDTH      ($bits(slot_t)),
          .RESET_VALUE(SLOT_IDLE)
      ) u_slot_reg (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (parent_slot[j]),
          .o_q    (slot_r[j])
      );
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        member_r <= '0;
      end else begin
        member_r <= parent_member;
      end
    end
  end

  assign o_slot   = g_level[FABRIC_LAT].slot_r;
  assign o_member = g_level[FABRIC_LAT].member_r;

  // RETURN TREES
  // The hold requests leave registers in the wrappers. The collector's hold
  // leaves a register next to the root, so it joins the tree at the root
  // register and skips the leaf level.
  logic [  NUM_INST-1:0] fail_leaf_r;
  logic [  NUM_INST-1:0] fail_root_r;
  logic [HOLD_NODES-1:0] hold_leaf_r;
  logic                  hold_root_r;
  logic [HOLD_NODES-1:0] hold_leaf_nxt;

  always_comb begin
    hold_leaf_nxt = '0;
    for (int unsigned i = 0; i < NUM_INST; i++) begin
      hold_leaf_nxt[i/FANOUT] = hold_leaf_nxt[i/FANOUT] | i_hold_req[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_leaf_r <= '0;
      fail_root_r <= '0;
      hold_leaf_r <= '0;
      hold_root_r <= 1'b0;
    end else begin
      fail_leaf_r <= i_fail_flag;
      fail_root_r <= fail_leaf_r;
      hold_leaf_r <= hold_leaf_nxt;
      hold_root_r <= (|hold_leaf_r) | i_capture_hold;
    end
  end

  assign o_fail_vec = fail_root_r;
  assign o_hold     = hold_root_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned HISTORY = (FABRIC_LAT > RETURN_LAT) ? FABRIC_LAT : RETURN_LAT;

  logic [HISTORY-1:0] live_q;  // reset history for the latency checks

  always_ff @(posedge i_clk) begin
    live_q <= {live_q[HISTORY-2:0], i_rst_n};
  end

  initial begin
    assert (RETURN_LAT == 2)
    else $error("cmb_fabric implements a two-stage return tree");
    assert (HOLD_NODES <= FANOUT)
    else $error("cmb_fabric hold tree has more than eight leaf nodes");
    assert (level_nodes(1) <= FANOUT)
    else $error("cmb_fabric root fan-out exceeds eight");
  end

  for (genvar i = 0; i < NUM_INST; i++) begin : g_check
    a_slot_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&live_q[FABRIC_LAT-1:0]) |-> (o_slot[i] == $past(
        i_slot, FABRIC_LAT
    )));
    a_member_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&live_q[FABRIC_LAT-1:0]) |-> (o_member[i] == $past(
        i_grp_mask[i] && i_run_active, FABRIC_LAT
    )));
    a_fail_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&live_q[RETURN_LAT-1:0]) |-> (o_fail_vec[i] == $past(
        i_fail_flag[i], RETURN_LAT
    )));
  end

  a_hold_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&live_q[RETURN_LAT-1:0]) |-> (o_hold == ($past(
      |i_hold_req, RETURN_LAT
  ) || $past(
      i_capture_hold
  ))));
`endif

endmodule
