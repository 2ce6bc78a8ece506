[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_fuse_port_fv cmb_pkg.sv cmb_fuse_pkg.sv cmb_fuse_port.sv cmb_fuse_port_fv.sv
prep -top cmb_fuse_port_fv

[files]
../rtl/pkg/cmb_pkg.sv
../rtl/repair/cmb_fuse_pkg.sv
../rtl/repair/cmb_fuse_port.sv
cmb_fuse_port_fv.sv
