[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_regfile_fv cmb_pkg.sv cmb_cfg_pkg.sv cmb_regfile.sv cmb_regfile_fv.sv
prep -top cmb_regfile_fv

[files]
../rtl/pkg/cmb_pkg.sv
../rtl/cfg/default/cmb_cfg_pkg.sv
../rtl/core/cmb_regfile.sv
cmb_regfile_fv.sv
