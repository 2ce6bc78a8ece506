rtl/pkg/cmb_pkg.sv
rtl/cfg/pnr/cmb_cfg_pkg.sv
rtl/prim/cmb_fifo.sv
rtl/prim/cmb_ram_sp.sv
rtl/prim/cmb_rf_1r1w.sv
rtl/prim/cmb_rst_sync.sv
rtl/prim/cmb_sync.sv
rtl/prim/cmb_keep_reg.sv
rtl/core/cmb_alg_rom.sv
rtl/core/cmb_apb_slave.sv
rtl/core/cmb_bridge_core.sv
rtl/core/cmb_bridge_tck.sv
rtl/core/cmb_fabric.sv
rtl/core/cmb_regfile.sv
rtl/core/cmb_scheduler.sv
rtl/core/cmb_seq_elem.sv
rtl/core/cmb_seq_fetch.sv
rtl/core/cmb_seq_loop.sv
rtl/core/cmb_sequencer.sv
rtl/core/cmb_tap_access.sv
rtl/core/cmb_tap_ctrl.sv
rtl/core/cmb_tap_regs.sv
rtl/wrap/cmb_wrap_addr.sv
rtl/wrap/cmb_wrap_bg.sv
rtl/wrap/cmb_wrap_cmp.sv
rtl/wrap/cmb_wrap_fifo.sv
rtl/wrap/cmb_wrapper.sv
rtl/diag/cmb_fail_log.sv
rtl/diag/cmb_collector.sv
rtl/repair/cmb_ra_reduce.sv
rtl/repair/cmb_ra_store.sv
rtl/repair/cmb_ra_search.sv
rtl/repair/cmb_ra.sv
rtl/repair/cmb_repair_seg.sv
rtl/repair/cmb_chain_tree.sv
rtl/repair/cmb_chain_ctrl.sv
rtl/repair/cmb_repair_ctrl.sv
rtl/repair/cmb_fuse_pkg.sv
rtl/repair/cmb_fuse_port.sv
rtl/repair/cmb_fuse_walk.sv
rtl/repair/cmb_fuse_prog.sv
rtl/repair/cmb_fuse_ctrl.sv
rtl/rom/cmb_rom_wrap.sv
rtl/rom/cmb_rom_ctrl.sv
rtl/cmb_top.sv
rtl/cmb_pnr_top.sv
