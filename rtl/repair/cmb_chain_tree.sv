// Registered fan-out of the repair chain commands to every segment.
module cmb_chain_tree
  import cmb_pkg::*;
#(
    localparam int unsigned NUM_INST = cmb_cfg_pkg::NUM_INST
) (
    input logic i_clk,
    input logic i_rst_n,

    input  chain_cmd_t                i_cmd,
    output chain_cmd_t [NUM_INST-1:0] o_cmd
);

  localparam int unsigned FANOUT = 8;

  // Nodes on level l, the last level has one node per segment
  function automatic int unsigned level_nodes(input int unsigned level);
    int unsigned span = 1;
    for (int unsigned l = level; l < CHAIN_LAT; l++) span = span * FANOUT;
    return (NUM_INST + span - 1) / span;
  endfunction

  // TREE
  // The depth is CHAIN_LAT in every build, so the controller's own delayed
  // shift enable matches the segments whatever the instance count.
  for (genvar l = 1; l <= CHAIN_LAT; l++) begin : g_level
    localparam int unsigned NODES = level_nodes(l);

    chain_cmd_t [NODES-1:0] cmd_r;
    chain_cmd_t [NODES-1:0] parent_cmd;

    for (genvar j = 0; j < NODES; j++) begin : g_node
      if (l == 1) begin : g_root
        assign parent_cmd[j] = i_cmd;
      end else begin : g_inner
        assign parent_cmd[j] = g_level[l-1].cmd_r[j/FANOUT];
      end

      // Sibling nodes share their input, so each sits in a kept register to
      // stop synthesis from merging the tree back into one node per level.
      cmb_keep_reg #(
          .WIDTH($bits(chain_cmd_t))
      ) u_cmd_reg (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (parent_cmd[j]),
          .o_q    (cmd_r[j])
      );
    end
  end

  assign o_cmd = g_level[CHAIN_LAT].cmd_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CHAIN_LAT-1:0] live_q;  // reset history for the latency check

  always_ff @(posedge i_clk) begin
    live_q <= {live_q[CHAIN_LAT-2:0], i_rst_n};
  end

  initial begin
    assert (level_nodes(1) == 1)
    else $error("cmb_chain_tree: more than one root node");
    for (int unsigned l = 2; l <= CHAIN_LAT; l++) begin
      assert (level_nodes(l) <= FANOUT * level_nodes(l - 1))
      else $error("cmb_chain_tree: fan-out above eight on level %0d", l);
    end
  end

  for (genvar i = 0; i < NUM_INST; i++) begin : g_check
    a_cmd_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (&live_q) |-> (o_cmd[i] == $past(
        i_cmd, CHAIN_LAT
    )))
    else $error("cmb_chain_tree: command of instance %0d off its latency", i);
  end

  a_reset_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !live_q[0] |-> (o_cmd == '0))
  else $error("cmb_chain_tree: command left over a reset");
`endif

endmodule
