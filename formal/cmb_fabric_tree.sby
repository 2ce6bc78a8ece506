[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_fabric_tree_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_keep_reg.sv cmb_fanout_tree.sv cmb_or_tree.sv cmb_fabric_tree_fv.sv
setattr -mod -unset keep_hierarchy
prep -top cmb_fabric_tree_fv

[files]
../rtl/pkg/cmb_pkg.sv
cmb_cfg_pkg.sv cfg_nine/cmb_cfg_pkg.sv
../rtl/prim/cmb_keep_reg.sv
../rtl/prim/cmb_fanout_tree.sv
../rtl/prim/cmb_or_tree.sv
cmb_fabric_tree_fv.sv
