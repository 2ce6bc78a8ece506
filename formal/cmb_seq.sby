[tasks]
prove
replay

[options]
prove: mode prove
# k-induction of length 3, so the proof is unbounded
prove: depth 3
replay: mode bmc
# Bounded at 20 cycles from reset, in which a test pass reaches its sixth
# instruction.
replay: depth 20
timeout 900

[engines]
prove: smtbmc yices
replay: abc bmc3

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top cmb_seq_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_ram_sp.sv cmb_alg_rom.sv cmb_seq_fetch.sv cmb_seq_loop.sv cmb_seq_elem.sv cmb_sequencer.sv cmb_seq_fv.sv
replay: read_slang -D FORMAL -D SYNTHESIS -D REPLAY --top cmb_seq_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_ram_sp.sv cmb_alg_rom.sv cmb_seq_fetch.sv cmb_seq_loop.sv cmb_seq_elem.sv cmb_sequencer.sv cmb_seq_fv.sv
prep -top cmb_seq_fv

[files]
../rtl/pkg/cmb_pkg.sv
../rtl/cfg/default/cmb_cfg_pkg.sv
cmb_ram_sp.sv cmb_ram_sp_any.sv
../rtl/core/cmb_alg_rom.sv
../rtl/core/cmb_seq_fetch.sv
../rtl/core/cmb_seq_loop.sv
../rtl/core/cmb_seq_elem.sv
../rtl/core/cmb_sequencer.sv
cmb_seq_fv.sv
