// Registered fan-out of a broadcast word or a per-leaf vector, one register per level.
module cmb_fanout_tree #(
    parameter int unsigned WIDTH = 1,  // bits per leaf
    parameter int unsigned N = 1,  // leaves
    parameter bit BROADCAST = 1'b1,  // every leaf gets i_data, else leaf i its own slice
    parameter int unsigned LEVELS = 1,
    localparam int unsigned IN_W = BROADCAST ? WIDTH : N * WIDTH
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [IN_W-1:0]            i_data,
    output logic [   N-1:0][WIDTH-1:0] o_data
);

  localparam int unsigned FANOUT = 8;

  // Leaves below one node of level l, the last level has one node per leaf
  function automatic int unsigned span(input int unsigned level);
    int unsigned leaves = 1;
    for (int unsigned l = level; l < LEVELS; l++) leaves = leaves * FANOUT;
    return leaves;
  endfunction

  function automatic int unsigned level_nodes(input int unsigned level);
    return (N + span(level) - 1) / span(level);
  endfunction

  if (BROADCAST) begin : g_broadcast
    // Sibling nodes share their input, so each sits in a kept register to
    // stop synthesis from merging the tree back into one node per level.
    for (genvar l = 1; l <= LEVELS; l++) begin : g_level
      localparam int unsigned NODES = level_nodes(l);

      logic [NODES-1:0][WIDTH-1:0] node_q;

      for (genvar j = 0; j < NODES; j++) begin : g_node
        logic [WIDTH-1:0] parent;

        if (l == 1) begin : g_root
          assign parent = i_data;
        end else begin : g_inner
          assign parent = g_level[l-1].node_q[j/FANOUT];
        end

        cmb_keep_reg #(
            .WIDTH      (WIDTH),
            .RESET_VALUE('0)
        ) u_reg (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_d    (parent),
            .o_q    (node_q[j])
        );
      end
    end

    assign o_data = g_level[LEVELS].node_q;

  end else begin : g_vector
    // Every bit has one destination, so a plain register per level will do.
    logic [LEVELS-1:0][N-1:0][WIDTH-1:0] stage_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_r <= '0;
      end else begin
        stage_r[0] <= i_data;
        for (int unsigned l = 1; l < LEVELS; l++) stage_r[l] <= stage_r[l-1];
      end
    end

    assign o_data = stage_r[LEVELS-1];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LEVELS-1:0] live_q;  // reset history for the latency check

  always_ff @(posedge i_clk) begin
    live_q <= LEVELS'({live_q, i_rst_n});
  end

  initial begin
    assert (LEVELS >= 1 && span(0) >= N)
    else $error("cmb_fanout_tree: %0d levels cannot reach %0d leaves", LEVELS, N);
  end

  for (genvar i = 0; i < N; i++) begin : g_check
    if (BROADCAST) begin : g_broadcast
      a_leaf_latency :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (&live_q) |-> (o_data[i] == $past(
          i_data, LEVELS
      )))
      else $error("cmb_fanout_tree: leaf %0d off its latency", i);
    end else begin : g_vector
      a_leaf_latency :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (&live_q) |-> (o_data[i] == $past(
          i_data[i*WIDTH+:WIDTH], LEVELS
      )))
      else $error("cmb_fanout_tree: leaf %0d off its latency", i);
    end
  end
`endif

endmodule
