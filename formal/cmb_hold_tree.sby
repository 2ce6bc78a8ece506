[options]
mode prove
timeout 900
# k-induction of length 4, so the proof is unbounded
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_hold_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_keep_reg.sv cmb_fifo.sv cmb_fabric.sv cmb_wrap_fifo.sv cmb_hold_fv.sv
setattr -mod -unset keep_hierarchy
prep -top cmb_hold_fv
flatten
memory_map
opt -fast

[files]
../rtl/pkg/cmb_pkg.sv
cmb_cfg_pkg.sv cfg_nine/cmb_cfg_pkg.sv
../rtl/prim/cmb_keep_reg.sv
../rtl/prim/cmb_fifo.sv
../rtl/core/cmb_fabric.sv
../rtl/wrap/cmb_wrap_fifo.sv
cmb_hold_fv.sv
