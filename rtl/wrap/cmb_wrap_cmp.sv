// Expected-data pipe, two-stage compare and fail counter of one instance.
module cmb_wrap_cmp
  import cmb_pkg::*;
#(
    parameter int unsigned INST_IDX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // descriptor of the access presented to the memory this cycle
    input logic      i_cmp,
    input logic      i_clear,
    input mem_addr_t i_addr,
    input bg_t       i_bg,
    input logic      i_pol,
    input tag_t      i_tag,

    input logic [DATA_W_MAX-1:0] i_rdata,
    input logic [DATA_W_MAX-1:0] i_cmp_mask,
    input logic                  i_count_clear,  // START accepted
    input logic                  i_check_fail,   // signature check, with compare 1

    output logic                       o_fail_flag,
    output logic                       o_cmp_valid,
    output logic      [DATA_W_MAX-1:0] o_cmp_bits,
    output mem_addr_t                  o_cmp_addr,
    output tag_t                       o_cmp_tag,
    output bg_t                        o_cmp_bg,
    output logic      [FAIL_CNT_W-1:0] o_fail_count
);

  localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[INST_IDX];
  localparam int unsigned READ_LAT = int'(CFG.read_lat);

  // EXPECTED-DATA PIPE
  // The descriptor waits out the read latency next to the memory.
  logic      pipe_cmp_r  [READ_LAT];
  logic      pipe_clear_r[READ_LAT];
  mem_addr_t pipe_addr_r [READ_LAT];
  bg_t       pipe_bg_r   [READ_LAT];
  logic      pipe_pol_r  [READ_LAT];
  tag_t      pipe_tag_r  [READ_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < READ_LAT; i++) begin
        pipe_cmp_r[i]   <= 1'b0;
        pipe_clear_r[i] <= 1'b0;
      end
    end else begin
      pipe_cmp_r[0]   <= i_cmp;
      pipe_clear_r[0] <= i_clear;
      for (int unsigned i = 1; i < READ_LAT; i++) begin
        pipe_cmp_r[i]   <= pipe_cmp_r[i-1];
        pipe_clear_r[i] <= pipe_clear_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_addr_r[0] <= i_addr;
    pipe_bg_r[0]   <= i_bg;
    pipe_pol_r[0]  <= i_pol;
    pipe_tag_r[0]  <= i_tag;
    for (int unsigned i = 1; i < READ_LAT; i++) begin
      pipe_addr_r[i] <= pipe_addr_r[i-1];
      pipe_bg_r[i]   <= pipe_bg_r[i-1];
      pipe_pol_r[i]  <= pipe_pol_r[i-1];
      pipe_tag_r[i]  <= pipe_tag_r[i-1];
    end
  end

  // COMPARE 1
  logic      [DATA_W_MAX-1:0] expected;
  logic      [DATA_W_MAX-1:0] diff_nxt;
  logic                       c1_valid_r;
  logic                       c1_clear_r;
  logic      [DATA_W_MAX-1:0] c1_diff_r;
  mem_addr_t                  c1_addr_r;
  bg_t                        c1_bg_r;
  tag_t                       c1_tag_r;

  cmb_wrap_bg #(
      .INST_IDX(INST_IDX)
  ) u_expected (
      .i_bg  (pipe_bg_r[READ_LAT-1]),
      .i_pol (pipe_pol_r[READ_LAT-1]),
      .i_addr(pipe_addr_r[READ_LAT-1]),
      .o_data(expected)
  );

  assign diff_nxt = pipe_cmp_r[READ_LAT-1] ? ((i_rdata ^ expected) & i_cmp_mask) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c1_clear_r <= 1'b0;
      c1_diff_r  <= '0;
    end else begin
      c1_valid_r <= pipe_cmp_r[READ_LAT-1];
      c1_clear_r <= pipe_clear_r[READ_LAT-1];
      c1_diff_r  <= diff_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_addr_r <= pipe_addr_r[READ_LAT-1];
    c1_bg_r   <= pipe_bg_r[READ_LAT-1];
    c1_tag_r  <= pipe_tag_r[READ_LAT-1];
  end

  // COMPARE 2
  logic                       c2_valid_r;
  logic                       c2_clear_r;
  logic                       c2_flag_r;
  logic      [DATA_W_MAX-1:0] c2_bits_r;
  mem_addr_t                  c2_addr_r;
  bg_t                        c2_bg_r;
  tag_t                       c2_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
      c2_clear_r <= 1'b0;
      c2_flag_r  <= 1'b0;
      c2_bits_r  <= '0;
    end else begin
      c2_valid_r <= c1_valid_r;
      c2_clear_r <= c1_clear_r;
      c2_flag_r  <= (|c1_diff_r) || i_check_fail;
      c2_bits_r  <= c1_diff_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_addr_r <= c1_addr_r;
    c2_bg_r   <= c1_bg_r;
    c2_tag_r  <= c1_tag_r;
  end

  assign o_fail_flag = c2_flag_r;
  assign o_cmp_valid = c2_valid_r;
  assign o_cmp_bits  = c2_bits_r;
  assign o_cmp_addr  = c2_addr_r;
  assign o_cmp_tag   = c2_tag_r;
  assign o_cmp_bg    = c2_bg_r;

  // FAIL COUNTER
  // A clear slot or a count clear restarts the count and still counts the fail
  // of its cycle.
  logic [FAIL_CNT_W-1:0] count_r;
  logic [FAIL_CNT_W-1:0] count_nxt;

  always_comb begin
    if (c2_clear_r || i_count_clear) begin
      count_nxt = FAIL_CNT_W'(c2_flag_r);
    end else if (c2_flag_r && (count_r != '1)) begin
      count_nxt = count_r + 1'b1;
    end else begin
      count_nxt = count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_fail_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_flag_on_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c2_flag_r && !c2_valid_r) |-> $past(
      i_check_fail
  ))
  else $error("cmb_wrap_cmp: fail flag on a slot without compare or check");

  a_check_apart_from_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check_fail |-> !c1_valid_r)
  else $error("cmb_wrap_cmp: signature check in the slot of a compare read");

  a_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '1 && !c2_clear_r && !i_count_clear) |=> (count_r == '1))
  else $error("cmb_wrap_cmp: fail counter wrapped");

  a_count_steps_by_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!c2_clear_r && !i_count_clear && !c2_flag_r) |=> $stable(
      count_r
  ))
  else $error("cmb_wrap_cmp: fail counter moved without a fail");
`endif

endmodule
