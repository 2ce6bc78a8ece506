[options]
mode prove
timeout 900
# k-induction of length 8, so the proof is unbounded
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_chain_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_keep_reg.sv cmb_repair_ctrl.sv cmb_chain_ctrl.sv cmb_chain_tree.sv cmb_repair_seg.sv cmb_chain_fv.sv
setattr -mod -unset keep_hierarchy
prep -top cmb_chain_fv

[files]
../rtl/pkg/cmb_pkg.sv
cmb_cfg_pkg.sv cfg_chain/cmb_cfg_pkg.sv
../rtl/prim/cmb_keep_reg.sv
../rtl/repair/cmb_repair_ctrl.sv
../rtl/repair/cmb_chain_ctrl.sv
../rtl/repair/cmb_chain_tree.sv
../rtl/repair/cmb_repair_seg.sv
cmb_chain_fv.sv
