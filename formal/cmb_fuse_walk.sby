[options]
mode prove
timeout 900
# k-induction of length 2, so the proof is unbounded
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_fuse_walk_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_fuse_pkg.sv cmb_fuse_port.sv cmb_fuse_walk.sv cmb_fuse_walk_fv.sv
prep -top cmb_fuse_walk_fv

[files]
../rtl/pkg/cmb_pkg.sv
../rtl/cfg/default/cmb_cfg_pkg.sv
../rtl/repair/cmb_fuse_pkg.sv
../rtl/repair/cmb_fuse_port.sv
../rtl/repair/cmb_fuse_walk.sv
cmb_fuse_walk_fv.sv
