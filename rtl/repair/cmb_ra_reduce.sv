// Two-stage reduction of a read's failing bits to a capped count and the two lowest positions.
module cmb_ra_reduce
  import cmb_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned COL_W  = 5,
    localparam int unsigned GROUP  = 16,
    localparam int unsigned GROUPS = (WIDTH + GROUP - 1) / GROUP
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_flush,    // drops the reads in flight
    input logic                  i_valid,
    input logic [DATA_W_MAX-1:0] i_bits,     // 1 = failing bit
    input logic [DATA_W_MAX-1:0] i_col_mask, // seeded columns

    // two cycles after i_bits
    output logic             o_valid,
    output logic [      1:0] o_count,    // failing bits, 3 means 3 or more
    output logic [COL_W-1:0] o_first,
    output logic [COL_W-1:0] o_second,
    output logic             o_seed_hit  // a seeded column failed
);

  localparam int unsigned LEAVES = (GROUPS <= 1) ? 1 : (1 << $clog2(GROUPS));
  localparam int unsigned POS_W = $clog2(LEAVES * GROUP);

  typedef struct packed {
    logic [1:0]       count;
    logic [POS_W-1:0] first;
    logic [POS_W-1:0] second;
  } red_t;

  localparam red_t RED_NONE = '{count: 2'd0, first: '0, second: '0};

  // The lower operand holds the lower positions.
  function automatic red_t merge(input red_t lower, input red_t upper);
    red_t merged;
    merged.count = (lower.count + upper.count > 3'd3) ? 2'd3 : lower.count + upper.count;
    merged.first = (lower.count != 2'd0) ? lower.first : upper.first;
    merged.second = (lower.count >= 2'd2) ? lower.second :
                    (lower.count == 2'd1) ? upper.first : upper.second;
    return merged;
  endfunction

  function automatic red_t reduce_group(input logic [GROUP-1:0] bits, input int unsigned base);
    red_t node[2*GROUP];
    node[0] = RED_NONE;
    for (int unsigned b = 0; b < GROUP; b++) begin
      node[GROUP+b] = '{count: {1'b0, bits[b]}, first: POS_W'(base + b), second: '0};
    end
    for (int unsigned n = GROUP - 1; n >= 1; n--) begin
      node[n] = merge(node[2*n], node[2*n+1]);
    end
    return node[1];
  endfunction

  // VALID PIPE
  logic group_valid_r;
  logic total_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      group_valid_r <= 1'b0;
      total_valid_r <= 1'b0;
    end else begin
      group_valid_r <= i_valid;
      total_valid_r <= group_valid_r;
    end
  end

  // STAGE 1: GROUPS OF 16 BITS
  logic [LEAVES*GROUP-1:0] bits_padded;
  logic [LEAVES*GROUP-1:0] mask_padded;
  red_t                    group_r     [LEAVES];
  logic [      GROUPS-1:0] group_hit_r;

  assign bits_padded = (LEAVES * GROUP)'(i_bits[WIDTH-1:0]);
  assign mask_padded = (LEAVES * GROUP)'(i_col_mask[WIDTH-1:0]);

  always_ff @(posedge i_clk) begin
    for (int unsigned g = 0; g < LEAVES; g++) begin
      group_r[g] <= (g < GROUPS) ? reduce_group(bits_padded[g*GROUP+:GROUP], g * GROUP) : RED_NONE;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_hit_r[g] <= |(bits_padded[g*GROUP+:GROUP] & mask_padded[g*GROUP+:GROUP]);
    end
  end

  // STAGE 2: MERGE GROUPS
  red_t total;
  red_t total_r;
  logic seed_hit_r;

  always_comb begin
    red_t node[2*LEAVES];
    node[0] = RED_NONE;
    for (int unsigned g = 0; g < LEAVES; g++) node[LEAVES+g] = group_r[g];
    for (int unsigned n = LEAVES - 1; n >= 1; n--) node[n] = merge(node[2*n], node[2*n+1]);
    total = node[1];
  end

  always_ff @(posedge i_clk) begin
    total_r    <= total;
    seed_hit_r <= |group_hit_r;
  end

  assign o_valid    = total_valid_r;
  assign o_count    = total_r.count;
  assign o_first    = COL_W'(total_r.first);
  assign o_second   = COL_W'(total_r.second);
  assign o_seed_hit = seed_hit_r;

  logic unused_high;
  assign unused_high = ^{i_bits, i_col_mask};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_positions_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r && total_r.count >= 2'd2 |-> total_r.first < total_r.second)
  else $error("cmb_ra_reduce: failing positions out of order");

  a_first_in_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r && total_r.count != 2'd0 |-> 32'(total_r.first) < WIDTH)
  else $error("cmb_ra_reduce: failing position past the width");

  a_second_in_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    total_valid_r && total_r.count >= 2'd2 |-> 32'(total_r.second) < WIDTH)
  else $error("cmb_ra_reduce: failing position past the width");
`endif

endmodule
