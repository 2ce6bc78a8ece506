// Cover points of the test plan on the default build, bound into the harness top.
module cmb_cover;

  import cmb_pkg::*;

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
  cover property (@(posedge cmb_tb_top.i_tck) cmb_tb_top.u_top.u_tap_access.u_bridge_tck.cancel);

  c_reset_in_pause :
  cover property (@(posedge cmb_tb_top.i_clk)
    cmb_tb_top.u_top.u_sequencer.pause_active_r && !cmb_tb_top.u_top.core_rst_raw_n);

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

endmodule

bind cmb_tb_top cmb_cover u_cover ();
