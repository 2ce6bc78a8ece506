[options]
mode prove
timeout 900
# k-induction of length 4, so the proof is unbounded
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_collector_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_fifo.sv cmb_fail_log.sv cmb_collector.sv cmb_collector_fv.sv
prep -top cmb_collector_fv

[files]
../rtl/pkg/cmb_pkg.sv
cmb_cfg_pkg.sv
../rtl/prim/cmb_fifo.sv
../rtl/diag/cmb_fail_log.sv
../rtl/diag/cmb_collector.sv
cmb_collector_fv.sv
