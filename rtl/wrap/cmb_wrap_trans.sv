// Content register, lane signatures and content-lost bit for transparent runs.
module cmb_wrap_trans
  import cmb_pkg::*;
#(
    parameter int unsigned INST_IDX = 0,
    localparam int unsigned LANES = (int'(cmb_cfg_pkg::INST[INST_IDX].width) + TSIG_W - 1) / TSIG_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // slot at the wrapper input
    input logic i_test_arrive,  // member slot of a test pass

    // access presented to the memory this cycle
    input logic      i_read,   // member read of a transparent run
    input logic      i_cmp,    // compare read of a transparent run
    input logic      i_write,  // member write of a test pass
    input tmode_e    i_tmode,
    input logic      i_check,  // member check slot
    input logic      i_clear,
    input logic      i_pol,
    input mem_addr_t i_addr,
    input bg_t       i_bg,

    input logic [DATA_W_MAX-1:0] i_rdata,
    input logic [DATA_W_MAX-1:0] i_cmp_mask,

    output logic [DATA_W_MAX-1:0] o_write_data,  // by the pol of this write

    output logic o_check_fail,  // with the compare 1 stage

    input  logic                         i_lost_clear,
    output logic [LANES-1:0][TSIG_W-1:0] o_sig_pred,
    output logic [LANES-1:0][TSIG_W-1:0] o_sig_test,
    output logic                         o_lost
);

  localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[INST_IDX];
  localparam int unsigned WIDTH = int'(CFG.width);
  localparam int unsigned READ_LAT = int'(CFG.read_lat);

  localparam logic [DATA_W_MAX-1:0] WIDTH_MASK = data_width_mask(WIDTH);

  function automatic logic [TSIG_W-1:0] misr_step(input logic [TSIG_W-1:0] sig,
                                                  input logic [TSIG_W-1:0] data);
    return ((sig << 1) ^ (sig[TSIG_W-1] ? TSIG_POLY : '0)) ^ data;
  endfunction

  // INVERTED BACKGROUND
  // ~B is formed from the access registers and waits out the read latency, so
  // the content register sees only an XOR behind the memory output.
  logic [DATA_W_MAX-1:0] inv_bg;

  cmb_wrap_bg #(
      .INST_IDX(INST_IDX)
  ) u_inv_bg (
      .i_bg  (i_bg),
      .i_pol (1'b1),
      .i_addr(i_addr),
      .o_data(inv_bg)
  );

  // READ PIPE
  logic                  pipe_read_r [READ_LAT];
  logic                  pipe_cmp_r  [READ_LAT];
  logic                  pipe_pred_r [READ_LAT];
  logic                  pipe_check_r[READ_LAT];
  logic                  pipe_clear_r[READ_LAT];
  logic                  pipe_pol_r  [READ_LAT];
  logic [DATA_W_MAX-1:0] pipe_inv_r  [READ_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < READ_LAT; i++) begin
        pipe_read_r[i]  <= 1'b0;
        pipe_cmp_r[i]   <= 1'b0;
        pipe_pred_r[i]  <= 1'b0;
        pipe_check_r[i] <= 1'b0;
        pipe_clear_r[i] <= 1'b0;
      end
    end else begin
      pipe_read_r[0]  <= i_read;
      pipe_cmp_r[0]   <= i_cmp;
      pipe_pred_r[0]  <= (i_tmode == TM_PREDICT);
      pipe_check_r[0] <= i_check;
      pipe_clear_r[0] <= i_clear;
      for (int unsigned i = 1; i < READ_LAT; i++) begin
        pipe_read_r[i]  <= pipe_read_r[i-1];
        pipe_cmp_r[i]   <= pipe_cmp_r[i-1];
        pipe_pred_r[i]  <= pipe_pred_r[i-1];
        pipe_check_r[i] <= pipe_check_r[i-1];
        pipe_clear_r[i] <= pipe_clear_r[i-1];
      end
    end
  end

  // Only reads load the wide stages, to keep them quiet in other runs
  always_ff @(posedge i_clk) begin
    if (i_read) begin
      pipe_pol_r[0] <= i_pol;
      pipe_inv_r[0] <= inv_bg;
    end
    for (int unsigned i = 1; i < READ_LAT; i++) begin
      if (pipe_read_r[i-1]) begin
        pipe_pol_r[i] <= pipe_pol_r[i-1];
        pipe_inv_r[i] <= pipe_inv_r[i-1];
      end
    end
  end

  // CONTENT REGISTER
  // Both the content K and K XOR ~B are loaded, so a write only selects one
  // of them by its pol. For a pol 1 read the raw data is the second one.
  logic                  read_last;
  logic                  read_pol;
  logic [DATA_W_MAX-1:0] read_inv;
  logic [DATA_W_MAX-1:0] keep_r;
  logic [DATA_W_MAX-1:0] keep_inv_r;

  assign read_last = pipe_read_r[READ_LAT-1];
  assign read_pol  = pipe_pol_r[READ_LAT-1];
  assign read_inv  = pipe_inv_r[READ_LAT-1];

  always_ff @(posedge i_clk) begin
    if (read_last) begin
      keep_r     <= (i_rdata ^ (read_pol ? read_inv : '0)) & WIDTH_MASK;
      keep_inv_r <= (i_rdata ^ (read_pol ? '0 : read_inv)) & WIDTH_MASK;
    end
  end

  assign o_write_data = i_pol ? keep_inv_r : keep_r;

  // SIGNATURE STAGE
  logic sig_step_r;
  logic sig_predict_r;
  logic sig_raw_inv_r;  // test pass read of pol 1, raw data is keep_inv_r
  logic sig_check_r;
  logic sig_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_step_r    <= 1'b0;
      sig_predict_r <= 1'b0;
      sig_raw_inv_r <= 1'b0;
      sig_check_r   <= 1'b0;
      sig_clear_r   <= 1'b0;
    end else begin
      sig_step_r    <= pipe_cmp_r[READ_LAT-1];
      sig_predict_r <= pipe_pred_r[READ_LAT-1];
      sig_raw_inv_r <= !pipe_pred_r[READ_LAT-1] && read_pol;
      sig_check_r   <= pipe_check_r[READ_LAT-1];
      sig_clear_r   <= pipe_clear_r[READ_LAT-1];
    end
  end

  logic [DATA_W_MAX-1:0]             sig_data;
  logic [     LANES-1:0][TSIG_W-1:0] sig_pred_r;
  logic [     LANES-1:0][TSIG_W-1:0] sig_test_r;
  logic                              sig_differ;

  assign sig_data = (sig_raw_inv_r ? keep_inv_r : keep_r) & i_cmp_mask & WIDTH_MASK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_pred_r <= {LANES{TSIG_SEED}};
      sig_test_r <= {LANES{TSIG_SEED}};
    end else if (sig_clear_r) begin
      sig_pred_r <= {LANES{TSIG_SEED}};
      sig_test_r <= {LANES{TSIG_SEED}};
    end else if (sig_step_r) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        if (sig_predict_r) begin
          sig_pred_r[k] <= misr_step(sig_pred_r[k], sig_data[k*TSIG_W+:TSIG_W]);
        end else begin
          sig_test_r[k] <= misr_step(sig_test_r[k], sig_data[k*TSIG_W+:TSIG_W]);
        end
      end
    end
  end

  assign sig_differ   = (sig_pred_r != sig_test_r);

  assign o_check_fail = sig_check_r && sig_differ;
  assign o_sig_pred   = sig_pred_r;
  assign o_sig_test   = sig_test_r;

  // CONTENT LOST
  // The mark ends when the check or close slot leaves the stimulus stage, after
  // the last write of the pass has been presented to the memory.
  logic unmark;
  logic marked_r;
  logic lost_r;

  assign unmark = (i_tmode == TM_CHECK) || (i_tmode == TM_CLOSE);

  always_ff @(posedge i_clk) begin
    if (!i_por_n) begin
      marked_r <= 1'b0;
      lost_r   <= 1'b0;
    end else if (!i_rst_n) begin
      marked_r <= 1'b0;
      lost_r   <= lost_r || marked_r || i_test_arrive;
    end else begin
      marked_r <= i_test_arrive || (marked_r && !unmark);
      lost_r   <= lost_r && !i_lost_clear;
    end
  end

  assign o_lost = lost_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  mem_addr_t pipe_addr_r  [READ_LAT];
  bg_t       pipe_bg_r    [READ_LAT];
  mem_addr_t keep_addr_r;
  bg_t       keep_bg_r;
  logic      keep_valid_r;

  always_ff @(posedge i_clk) begin
    pipe_addr_r[0] <= i_addr;
    pipe_bg_r[0]   <= i_bg;
    for (int unsigned i = 1; i < READ_LAT; i++) begin
      pipe_addr_r[i] <= pipe_addr_r[i-1];
      pipe_bg_r[i]   <= pipe_bg_r[i-1];
    end
    if (read_last) begin
      keep_addr_r <= pipe_addr_r[READ_LAT-1];
      keep_bg_r   <= pipe_bg_r[READ_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) keep_valid_r <= 1'b0;
    else if (read_last) keep_valid_r <= 1'b1;
  end

  logic read_in_flight;

  always_comb begin
    read_in_flight = 1'b0;
    for (int unsigned i = 0; i < READ_LAT; i++) read_in_flight = read_in_flight || pipe_read_r[i];
  end

  // K is not checked against the memory, so a write that overtakes the read
  // of its word would go unnoticed in simulation without these.
  a_write_after_its_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> (keep_valid_r && keep_addr_r == i_addr && keep_bg_r == i_bg))
  else $error("cmb_wrap_trans %0d: test pass write before the read of its word", INST_IDX);

  a_no_write_under_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !read_in_flight)
  else $error("cmb_wrap_trans %0d: test pass write while a read is in flight", INST_IDX);

  a_check_not_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check |-> !(i_read || i_cmp || i_write))
  else $error("cmb_wrap_trans %0d: check slot carries an access", INST_IDX);

  a_lost_only_by_reset :
  assert property (@(posedge i_clk) disable iff (!i_por_n) (!lost_r && i_rst_n) |=> !lost_r)
  else $error("cmb_wrap_trans %0d: content lost set outside a core reset", INST_IDX);

  a_mark_cleared_by_reset :
  assert property (@(posedge i_clk) disable iff (!i_por_n) !i_rst_n |=> !marked_r)
  else $error("cmb_wrap_trans %0d: mark kept through a core reset", INST_IDX);
`endif

endmodule
