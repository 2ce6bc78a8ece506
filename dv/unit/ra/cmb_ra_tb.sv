// Redundancy analysis of every spare configuration side by side, driven from C++.
module cmb_ra_tb
  import cmb_pkg::*;
#(
    parameter int unsigned LANES = 15
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic         [LANES-1:0] i_pass_start,
    input repair_word_t [LANES-1:0] i_seed,
    input logic         [LANES-1:0] i_seal,

    input logic      [LANES-1:0]                 i_cmp_valid,
    input logic      [LANES-1:0][DATA_W_MAX-1:0] i_cmp_bits,
    input mem_addr_t [LANES-1:0]                 i_cmp_addr,

    output logic         [LANES-1:0]      o_busy,
    output logic         [LANES-1:0]      o_valid,
    output logic         [LANES-1:0][1:0] o_verdict,
    output repair_word_t [LANES-1:0]      o_word,

    // shape of each lane, read back by the C++ side
    output logic [LANES-1:0][7:0] o_lane_width,
    output logic [LANES-1:0][2:0] o_lane_spare_rows,
    output logic [LANES-1:0][1:0] o_lane_spare_cols,
    output logic [LANES-1:0][1:0] o_lane_bank_w,
    output logic [LANES-1:0][4:0] o_lane_row_w
);

  // LANE SHAPES
  // Lane l has l / 3 spare rows and l % 3 spare columns and one of four shapes:
  // 1024 rows x 32 bits, 256 rows x 64 bits, 2 banks x 160 rows x 40 bits and
  // 384 rows x 144 bits.
  localparam int unsigned SHAPE_OF[15] = '{0, 1, 2, 1, 0, 2, 2, 0, 1, 0, 2, 1, 1, 0, 3};
  localparam int unsigned WIDTH_OF[4] = '{32, 64, 40, 144};
  localparam int unsigned BANK_W_OF[4] = '{0, 0, 1, 0};
  localparam int unsigned ROW_W_OF[4] = '{10, 8, 8, 9};

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ra_verdict_e verdict;

    cmb_ra #(
        .SPARE_ROWS(l / 3),
        .SPARE_COLS(l % 3),
        .WIDTH     (WIDTH_OF[SHAPE_OF[l]]),
        .BANK_W    (BANK_W_OF[SHAPE_OF[l]]),
        .ROW_W     (ROW_W_OF[SHAPE_OF[l]])
    ) u_ra (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_pass_start(i_pass_start[l]),
        .i_seed      (i_seed[l]),
        .i_seal      (i_seal[l]),
        .i_cmp_valid (i_cmp_valid[l]),
        .i_cmp_bits  (i_cmp_bits[l]),
        .i_cmp_addr  (i_cmp_addr[l]),
        .o_busy      (o_busy[l]),
        .o_valid     (o_valid[l]),
        .o_verdict   (verdict),
        .o_word      (o_word[l])
    );

    assign o_verdict[l] = verdict;
    assign o_lane_width[l] = 8'(WIDTH_OF[SHAPE_OF[l]]);
    assign o_lane_spare_rows[l] = 3'(l / 3);
    assign o_lane_spare_cols[l] = 2'(l % 3);
    assign o_lane_bank_w[l] = 2'(BANK_W_OF[SHAPE_OF[l]]);
    assign o_lane_row_w[l] = 5'(ROW_W_OF[SHAPE_OF[l]]);
  end

endmodule
