[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top cmb_fifo_fv cmb_fifo.sv cmb_fifo_fv.sv
prep -top cmb_fifo_fv

[files]
../rtl/prim/cmb_fifo.sv
cmb_fifo_fv.sv
