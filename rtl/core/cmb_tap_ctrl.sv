// IEEE 1149.1 TAP controller with instruction register and TDO stage.
module cmb_tap_ctrl
  import cmb_pkg::*;
(
    input  logic            i_tck,
    input  logic            i_trst_n,
    input  logic            i_tms,
    input  logic            i_tdi,
    input  logic            i_dr_tdo,
    output logic            o_tdo,
    output logic            o_tdo_en,
    output logic [IR_W-1:0] o_ir,
    output logic            o_test_logic_reset,
    output logic            o_capture_dr,
    output logic            o_shift_dr,
    output logic            o_update_dr
);

  // Customary 1149.1 state encoding
  typedef enum logic [3:0] {
    TAP_EXIT2_DR         = 4'h0,
    TAP_EXIT1_DR         = 4'h1,
    TAP_SHIFT_DR         = 4'h2,
    TAP_PAUSE_DR         = 4'h3,
    TAP_SELECT_IR_SCAN   = 4'h4,
    TAP_UPDATE_DR        = 4'h5,
    TAP_CAPTURE_DR       = 4'h6,
    TAP_SELECT_DR_SCAN   = 4'h7,
    TAP_EXIT2_IR         = 4'h8,
    TAP_EXIT1_IR         = 4'h9,
    TAP_SHIFT_IR         = 4'hA,
    TAP_PAUSE_IR         = 4'hB,
    TAP_RUN_TEST_IDLE    = 4'hC,
    TAP_UPDATE_IR        = 4'hD,
    TAP_CAPTURE_IR       = 4'hE,
    TAP_TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  localparam logic [IR_W-1:0] IR_CAPTURE = IR_W'(4'b0101);

  tap_state_e state_r;
  tap_state_e state_nxt;
  logic [IR_W-1:0] ir_r;
  logic [IR_W-1:0] ir_nxt;
  logic [IR_W-1:0] ir_shift_r;
  logic [IR_W-1:0] ir_shift_nxt;
  logic tdo_r;
  logic tdo_en_r;

  // NEXT STATE
  always_comb begin
    unique case (state_r)
      TAP_TEST_LOGIC_RESET: state_nxt = i_tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_nxt = i_tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   state_nxt = i_tms ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_nxt = i_tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_nxt = i_tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_nxt = i_tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_nxt = i_tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   state_nxt = i_tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_nxt = i_tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_nxt = i_tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_nxt = i_tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_nxt = i_tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              state_nxt = TAP_TEST_LOGIC_RESET;
    endcase
  end

  // INSTRUCTION REGISTER
  always_comb begin
    ir_shift_nxt = ir_shift_r;
    if (state_r == TAP_CAPTURE_IR) begin
      ir_shift_nxt = IR_CAPTURE;
    end else if (state_r == TAP_SHIFT_IR) begin
      ir_shift_nxt = {i_tdi, ir_shift_r[IR_W-1:1]};
    end

    ir_nxt = ir_r;
    if (state_r == TAP_TEST_LOGIC_RESET) begin
      ir_nxt = IR_IDCODE;
    end else if (state_r == TAP_UPDATE_IR) begin
      ir_nxt = ir_shift_r;
    end
  end

  // TRST acts without TCK and is released here without a synchronizer.
  // Test-Logic-Reset holds under TMS = 1, so a release near a TCK edge is safe
  // as long as the host keeps TMS high at that edge.
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state_r    <= TAP_TEST_LOGIC_RESET;
      ir_r       <= IR_IDCODE;
      ir_shift_r <= IR_CAPTURE;
    end else begin
      state_r    <= state_nxt;
      ir_r       <= ir_nxt;
      ir_shift_r <= ir_shift_nxt;
    end
  end

  // TDO ON FALLING EDGE
  always_ff @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end else begin
      tdo_r    <= (state_r == TAP_SHIFT_IR) ? ir_shift_r[0] : i_dr_tdo;
      tdo_en_r <= (state_r == TAP_SHIFT_IR) || (state_r == TAP_SHIFT_DR);
    end
  end

  // OUTPUTS
  assign o_tdo              = tdo_r;
  assign o_tdo_en           = tdo_en_r;
  assign o_ir               = ir_r;
  assign o_test_logic_reset = (state_r == TAP_TEST_LOGIC_RESET);
  assign o_capture_dr       = (state_r == TAP_CAPTURE_DR);
  assign o_shift_dr         = (state_r == TAP_SHIFT_DR);
  assign o_update_dr        = (state_r == TAP_UPDATE_DR);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Five TMS ones reach Test-Logic-Reset from any state
  a_tms_reset :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
    i_tms ##1 i_tms ##1 i_tms ##1 i_tms ##1 i_tms |=> state_r == TAP_TEST_LOGIC_RESET)
  else $error("TAP not in Test-Logic-Reset after five TMS ones");

  a_tlr_idcode :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
    state_r == TAP_TEST_LOGIC_RESET |=> ir_r == IR_IDCODE)
  else $error("IR not IDCODE after Test-Logic-Reset");

  // A TRST pulse between two edges also changes the IR and leaves Test-Logic-Reset
  a_ir_stable :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
    (state_r != TAP_UPDATE_IR) && (state_r != TAP_TEST_LOGIC_RESET)
      |=> $stable(
      ir_r
  ) || (state_r == TAP_TEST_LOGIC_RESET))
  else $error("IR changed outside Update-IR");

  a_ir_capture :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
    state_r == TAP_CAPTURE_IR |=> ir_shift_r == IR_CAPTURE)
  else $error("IR capture value wrong");
`endif

endmodule
