[options]
mode prove
timeout 900
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_bridge_fv cmb_pkg.sv cmb_sync.sv cmb_rst_sync.sv cmb_bridge_tck.sv cmb_bridge_core.sv cmb_bridge_fv.sv
prep -top cmb_bridge_fv
flatten
memory_map
opt -fast
splitcells
opt_clean -purge

[files]
../rtl/pkg/cmb_pkg.sv
../rtl/prim/cmb_sync.sv
../rtl/prim/cmb_rst_sync.sv
../rtl/core/cmb_bridge_tck.sv
../rtl/core/cmb_bridge_core.sv
cmb_bridge_fv.sv
