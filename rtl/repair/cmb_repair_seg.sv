// Repair chain segment of one instance, placed beside its wrapper and analysis.
module cmb_repair_seg
  import cmb_pkg::*;
#(
    parameter int unsigned INST_IDX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input chain_cmd_t i_cmd,  // from the fan-out tree

    // serial path, towards instance 0 and the controller
    input  logic i_serial,
    output logic o_serial,

    // own analysis
    input logic         i_ra_valid,
    input ra_verdict_e  i_ra_verdict,
    input repair_word_t i_ra_word,

    // own wrapper
    input  repair_word_t i_applied,
    output logic         o_update,
    output repair_word_t o_word
);

  localparam inst_cfg_t CFG = cmb_cfg_pkg::INST[INST_IDX];
  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);
  localparam int unsigned SEG_LEN = repair_seg_len(SPARE_ROWS, SPARE_COLS);

  // CAPTURE SOURCE
  // The analysis is cleared at every pass start, so a run that selects no
  // instance leaves it without a verdict and the applied word is taken.
  logic         take_merged;
  repair_word_t source;

  assign take_merged = i_cmd.use_analysis && i_ra_valid &&
                       ((i_ra_verdict == RA_CLEAN) || (i_ra_verdict == RA_REPAIRABLE));
  assign source = take_merged ? i_ra_word : i_applied;

  // SHIFT REGISTER
  if (SEG_LEN == 0) begin : g_empty
    assign o_serial = i_serial;
    assign o_word   = '0;

    logic unused_seg;
    assign unused_seg = ^{i_cmd.shift, i_cmd.capture, i_cmd.clear, source};
  end else begin : g_bits
    logic [ SEG_LEN-1:0] seg_r;
    logic [REPAIR_W-1:0] captured;

    assign captured = repair_compress(source, SPARE_ROWS, SPARE_COLS);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seg_r <= '0;
      end else if (i_cmd.clear) begin
        seg_r <= '0;
      end else if (i_cmd.capture) begin
        seg_r <= captured[SEG_LEN-1:0];
      end else if (i_cmd.shift) begin
        seg_r <= {i_serial, seg_r[SEG_LEN-1:1]};
      end
    end

    assign o_serial = seg_r[0];
    assign o_word   = repair_expand(REPAIR_W'(seg_r), SPARE_ROWS, SPARE_COLS);

    if (SEG_LEN < REPAIR_W) begin : g_unused
      logic unused_capture;
      assign unused_capture = ^captured[REPAIR_W-1:SEG_LEN];
    end
  end

  assign o_update = i_cmd.update;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic live_q;  // a cycle out of reset

  always_ff @(posedge i_clk) begin
    live_q <= i_rst_n;
  end

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_cmd.shift, i_cmd.capture, i_cmd.update, i_cmd.clear}
  ))
  else $error("cmb_repair_seg: two commands at once");

  a_update_applies_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_q && i_cmd.update) |=> (i_applied == $past(
      o_word
  )))
  else $error("cmb_repair_seg: applied repair differs from the segment");

  a_capture_takes_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_q && i_cmd.capture) |=> (o_word == $past(
      repair_expand(repair_compress(source, SPARE_ROWS, SPARE_COLS), SPARE_ROWS, SPARE_COLS)
  )))
  else $error("cmb_repair_seg: capture took another word than its source");

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.clear |=> (o_word == '0))
  else $error("cmb_repair_seg: segment not empty after clear");

  a_hold_without_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_q && !(i_cmd.shift || i_cmd.capture || i_cmd.clear)) |=> $stable(
      o_word
  ))
  else $error("cmb_repair_seg: segment changed without a command");

  a_analysis_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ra_valid ##1 i_ra_valid) |-> $stable(
      i_ra_word
  ))
  else $error("cmb_repair_seg: analysis word changed while valid");
`endif

endmodule
