rtl/pkg/cmb_pkg.sv
rtl/cfg/max/cmb_cfg_pkg.sv
-F rtl/cmb_units.f
