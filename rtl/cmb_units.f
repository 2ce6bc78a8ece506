prim/cmb_fifo.sv
prim/cmb_ram_sp.sv
prim/cmb_rf_1r1w.sv
prim/cmb_rst_sync.sv
prim/cmb_async_rst_sync.sv
prim/cmb_sync.sv
prim/cmb_keep_reg.sv
prim/cmb_fanout_tree.sv
prim/cmb_or_tree.sv
core/cmb_reset.sv
core/cmb_alg_rom.sv
core/cmb_apb_slave.sv
core/cmb_bridge_core.sv
core/cmb_bridge_tck.sv
core/cmb_fabric.sv
core/cmb_regfile.sv
core/cmb_scheduler.sv
core/cmb_seq_elem.sv
core/cmb_seq_fetch.sv
core/cmb_seq_loop.sv
core/cmb_sequencer.sv
core/cmb_tap_access.sv
core/cmb_tap_ctrl.sv
core/cmb_tap_regs.sv
wrap/cmb_wrap_addr.sv
wrap/cmb_wrap_bg.sv
wrap/cmb_wrap_cmp.sv
wrap/cmb_wrap_trans.sv
wrap/cmb_wrap_fifo.sv
wrap/cmb_wrapper.sv
diag/cmb_fail_log.sv
diag/cmb_collector.sv
repair/cmb_ra_reduce.sv
repair/cmb_ra_store.sv
repair/cmb_ra_search.sv
repair/cmb_ra.sv
repair/cmb_repair_seg.sv
repair/cmb_chain_tree.sv
repair/cmb_chain_ctrl.sv
repair/cmb_repair_ctrl.sv
repair/cmb_fuse_pkg.sv
repair/cmb_fuse_port.sv
repair/cmb_fuse_walk.sv
repair/cmb_fuse_prog.sv
repair/cmb_fuse_ctrl.sv
rom/cmb_rom_wrap.sv
rom/cmb_rom_ctrl.sv
cmb_top.sv
