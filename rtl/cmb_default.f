rtl/pkg/cmb_pkg.sv
rtl/cfg/default/cmb_cfg_pkg.sv
-F rtl/cmb_units.f
