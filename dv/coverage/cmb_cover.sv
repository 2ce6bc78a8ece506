// Cover points of the test plan on the default build, bound into the harness top.
module cmb_cover;

  import cmb_pkg::*;

  // ARMING
  // Flops start from random values, so nothing counts before the first reset
  // of their domain has reached them. The flags alone start from 0.
  logic core_reset_seen;
  logic por_reset_seen;
  logic tap_reset_seen;

  initial begin
    core_reset_seen = 1'b0;
    por_reset_seen  = 1'b0;
    tap_reset_seen  = 1'b0;
  end

  always @(posedge cmb_tb_top.i_clk) begin
    if (!cmb_tb_top.u_top.core_rst_n) core_reset_seen <= 1'b1;
    if (!cmb_tb_top.u_top.por_rst_n) por_reset_seen <= 1'b1;
  end

  always @(posedge cmb_tb_top.i_tck) begin
    if (!cmb_tb_top.u_top.u_tap_access.u_bridge_tck.i_trst_n
        || !cmb_tb_top.u_top.u_tap_access.u_bridge_tck.i_rst_n) begin
      tap_reset_seen <= 1'b1;
    end
  end

  default disable iff (!core_reset_seen);

  // REGISTER ACCESS
  c_both_masters :
  cover property (@(posedge cmb_tb_top.i_clk)
    cmb_tb_top.u_top.u_regfile.i_tap_req && cmb_tb_top.u_top.u_regfile.i_apb_req);

  c_busy_write_refused :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_regfile.acc_valid
    && cmb_tb_top.u_top.u_regfile.acc_write && cmb_tb_top.u_top.u_regfile.run_changing
    && cmb_tb_top.u_top.u_regfile.run_busy);

  // BRIDGE AND RESETS
  c_bridge_met_reset :
  cover property (@(posedge cmb_tb_top.i_clk)
    cmb_tb_top.u_top.u_tap_access.u_bridge_core.answer_reset);

  c_bridge_cancel :
  cover property (@(posedge cmb_tb_top.i_tck) disable iff (!tap_reset_seen)
    cmb_tb_top.u_top.u_tap_access.u_bridge_tck.cancel);

  c_reset_in_pause :
  cover property (@(posedge cmb_tb_top.i_clk)
    cmb_tb_top.u_top.u_sequencer.pause_active_r && !cmb_tb_top.u_top.u_reset.core_pins_n);

  // RUNS
  c_abort_busy :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_regfile.o_abort);

  c_step_budget :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_regfile.i_done_pulse
    && (cmb_tb_top.u_top.u_regfile.i_err_code == ERR_STEP_BUDGET));

  // FAIL CAPTURE
  c_log_overflow :
  cover property (@(posedge cmb_tb_top.i_clk)
    cmb_tb_top.u_top.g_diag.u_collector.take_all && !cmb_tb_top.u_top.g_diag.u_collector.aborting);

  c_vector_hold :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.g_diag.u_collector.vec_hold);

  c_stopped :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.g_diag.u_collector.o_stopped);

  c_resume :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.g_diag.u_collector.resume_ok);

  c_abort_stopped :
  cover property (@(posedge cmb_tb_top.i_clk)
    cmb_tb_top.u_top.g_diag.u_collector.stopped_r && cmb_tb_top.u_top.g_diag.u_collector.i_abort);

  // REPAIR CHAIN
  c_chain_replace :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.g_repair.u_chain_ctrl.rotation_done
    && cmb_tb_top.u_top.g_repair.u_chain_ctrl.host_r
    && cmb_tb_top.u_top.g_repair.u_chain_ctrl.subst_r);

  c_chain_collect :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.g_repair.u_chain_ctrl.window_load);

  // Refused for the missing contents alone, with the chain and the run idle
  logic update_alone;

  assign update_alone = cmb_tb_top.u_top.g_repair.u_repair_ctrl.chain_cmd_write
    && (cmb_tb_top.u_top.g_repair.u_repair_ctrl.chain_cmd == (1 << CHAIN_UPDATE));

  c_chain_update_invalid :
  cover property (@(posedge cmb_tb_top.i_clk) update_alone
    && !cmb_tb_top.u_top.g_repair.u_repair_ctrl.i_chain_valid
    && !cmb_tb_top.u_top.g_repair.u_repair_ctrl.i_run_busy
    && !cmb_tb_top.u_top.g_repair.u_repair_ctrl.i_fuse_busy
    && !cmb_tb_top.u_top.g_repair.u_repair_ctrl.o_chain_busy);

  // FUSES
  c_fuse_rotation_load :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.g_repair.u_chain_ctrl.replace_now
    && !cmb_tb_top.u_top.g_repair.u_chain_ctrl.host_r);

  c_fuse_rotation_program :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.g_repair.u_chain_ctrl.o_fuse_at
    && !cmb_tb_top.u_top.g_repair.u_chain_ctrl.subst_r);

  c_fuse_pulse_cut :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.g_repair.u_fuse_ctrl.u_port.active_r
    && cmb_tb_top.u_top.g_repair.u_fuse_ctrl.u_port.pgm_r && !cmb_tb_top.u_top.core_rst_n);

  // TRANSPARENT RULE ERRORS
  c_trans_rule_first_op :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_regfile.i_done_pulse
    && (cmb_tb_top.u_top.u_regfile.i_err_code == ERR_T_FIRST_OP));

  c_trans_rule_read_pol :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_regfile.i_done_pulse
    && (cmb_tb_top.u_top.u_regfile.i_err_code == ERR_T_READ_POL));

  c_trans_rule_state :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_regfile.i_done_pulse
    && (cmb_tb_top.u_top.u_regfile.i_err_code == ERR_T_STATE));

  // TRANSPARENT START REFUSALS
  logic mode_refusal;

  assign mode_refusal = cmb_tb_top.u_top.u_regfile.start_mode_refusal;

  c_trans_refused_rom :
  cover property (@(posedge cmb_tb_top.i_clk)
    mode_refusal && (cmb_tb_top.u_top.u_regfile.start_mode_code == ERR_T_ROM));

  c_trans_refused_stop :
  cover property (@(posedge cmb_tb_top.i_clk)
    mode_refusal && (cmb_tb_top.u_top.u_regfile.start_mode_code == ERR_T_STOP));

  c_trans_refused_retest :
  cover property (@(posedge cmb_tb_top.i_clk)
    mode_refusal && (cmb_tb_top.u_top.u_regfile.start_mode_code == ERR_T_RETEST));

  // TRANSPARENT ABORT
  c_trans_abort_held :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_sequencer.held_r);

  c_trans_pause_cut :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_sequencer.pause_active_r
    && (cmb_tb_top.u_top.u_sequencer.pause_left_r != '0)
    && cmb_tb_top.u_top.u_sequencer.abort_held);

  // END OF A TEST PASS
  c_trans_check_slot :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_sequencer.o_slot.tmode == TM_CHECK);

  c_trans_close_slot :
  cover property (@(posedge cmb_tb_top.i_clk) cmb_tb_top.u_top.u_sequencer.o_slot.tmode == TM_CLOSE);

  // PER INSTANCE
  // The lane counts follow the instance widths of the build. The default
  // build has instances of 1, 2 and 5 lanes and none of 3 or 4.
  localparam int unsigned N = cmb_cfg_pkg::NUM_INST;

  logic [N-1:0] lost_set;
  logic [N-1:0] lost_por_clear;
  logic [N-1:0] lost_host_clear;
  logic [N-1:0] check_differs;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TSIG_LANES:1][N-1:0] check_lanes;  // check of stepped signatures, by lane count
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar i = 0; i < N; i++) begin : g_inst
    localparam int unsigned LANES = (int'(cmb_cfg_pkg::INST[i].width) + TSIG_W - 1) / TSIG_W;

    assign lost_set[i] = !cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.i_rst_n
      && cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.i_por_n
      && !cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.lost_r
      && (cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.marked_r
      || cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.i_test_arrive);
    assign lost_por_clear[i] = cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.lost_r
      && !cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.i_por_n;
    assign lost_host_clear[i] = cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.lost_r
      && cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.i_lost_clear
      && cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.i_rst_n
      && cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.i_por_n;
    assign check_differs[i] = cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.o_check_fail;

    for (genvar k = 1; k <= TSIG_LANES; k++) begin : g_lanes
      assign check_lanes[k][i] = (k == LANES)
        && cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.sig_check_r
        && (cmb_tb_top.u_top.g_wrap[i].u_wrapper.g_trans.u_trans.sig_pred_r[LANES-1] != TSIG_SEED);
    end
  end

  // CONTENT LOST
  c_trans_lost_by_reset :
  cover property (@(posedge cmb_tb_top.i_clk) disable iff (!por_reset_seen) |lost_set);

  c_trans_lost_por_clear :
  cover property (@(posedge cmb_tb_top.i_clk) disable iff (!por_reset_seen) |lost_por_clear);

  c_trans_lost_host_clear :
  cover property (@(posedge cmb_tb_top.i_clk) disable iff (!por_reset_seen) |lost_host_clear);

  // SIGNATURE CHECK
  c_trans_check_1_lane :
  cover property (@(posedge cmb_tb_top.i_clk) |check_lanes[1]);

  c_trans_check_2_lanes :
  cover property (@(posedge cmb_tb_top.i_clk) |check_lanes[2]);

  c_trans_check_5_lanes :
  cover property (@(posedge cmb_tb_top.i_clk) |check_lanes[5]);

  c_trans_check_differs :
  cover property (@(posedge cmb_tb_top.i_clk) |check_differs);

endmodule

bind cmb_tb_top cmb_cover u_cover ();
