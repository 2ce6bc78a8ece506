[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_fabric_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_keep_reg.sv cmb_fabric.sv cmb_fabric_fv.sv
setattr -mod -unset keep_hierarchy
prep -top cmb_fabric_fv

[files]
../rtl/pkg/cmb_pkg.sv
cmb_cfg_pkg.sv cfg_nine/cmb_cfg_pkg.sv
../rtl/prim/cmb_keep_reg.sv
../rtl/core/cmb_fabric.sv
cmb_fabric_fv.sv
