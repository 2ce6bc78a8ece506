rtl/pkg/cmb_pkg.sv
rtl/cfg/pnr/cmb_cfg_pkg.sv
-F rtl/cmb_units.f
rtl/cmb_pnr_top.sv
