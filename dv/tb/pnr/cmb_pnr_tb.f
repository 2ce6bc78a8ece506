-f rtl/cmb_pnr.f
+incdir+dv/tb/pnr
dv/tb/pnr/cmb_fakeram.sv
dv/tb/pnr/fakeram7_256x32.sv
dv/tb/pnr/fakeram7_64x21.sv
dv/tb/pnr/fakeram7_128x64.sv
dv/tb/pnr/fakeram7_2048x39.sv
