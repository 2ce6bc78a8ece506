// Registered OR tree of N words, fan-in of at most eight and one register per level.
module cmb_or_tree #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned N      = 1,
    parameter int unsigned LEVELS = 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [    N-1:0][WIDTH-1:0] i_data,
    output logic [WIDTH-1:0]            o_data
);

  localparam int unsigned FANIN = 8;

  // Nodes of level l, one node at the last level
  function automatic int unsigned level_nodes(input int unsigned level);
    int unsigned leaves = 1;
    for (int unsigned l = 0; l < level; l++) leaves = leaves * FANIN;
    return (N + leaves - 1) / leaves;
  endfunction

  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned NODES = level_nodes(l);
    localparam int unsigned INPUTS = (l == 1) ? N : level_nodes(l - 1);

    logic [INPUTS-1:0][WIDTH-1:0] child;
    logic [ NODES-1:0][WIDTH-1:0] node_nxt;
    logic [ NODES-1:0][WIDTH-1:0] node_r;

    if (l == 1) begin : g_leaf
      assign child = i_data;
    end else begin : g_inner
      assign child = g_level[l-1].node_r;
    end

    always_comb begin
      node_nxt = '0;
      for (int unsigned i = 0; i < INPUTS; i++) begin
        node_nxt[i/FANIN] = node_nxt[i/FANIN] | child[i];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        node_r <= '0;
      end else begin
        node_r <= node_nxt;
      end
    end
  end

  assign o_data = g_level[LEVELS].node_r[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LEVELS-1:0] live_q;  // reset history for the latency check

  always_ff @(posedge i_clk) begin
    live_q <= LEVELS'({live_q, i_rst_n});
  end

  initial begin
    assert (LEVELS >= 1 && level_nodes(LEVELS) == 1)
    else $error("cmb_or_tree: %0d levels cannot gather %0d words", LEVELS, N);
  end

  function automatic logic [WIDTH-1:0] or_all(input logic [N-1:0][WIDTH-1:0] words);
    logic [WIDTH-1:0] sum = '0;
    for (int unsigned i = 0; i < N; i++) sum = sum | words[i];
    return sum;
  endfunction

  a_or_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&live_q) |-> (o_data == $past(
      or_all(i_data), LEVELS
  )))
  else $error("cmb_or_tree: output off its latency");
`endif

endmodule
