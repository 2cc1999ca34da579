[options]
mode prove

[engines]
abc pdr

[script]
read -formal jx_fifo.v
read -formal jx_fifo_fv.sv
prep -top jx_fifo_fv

[files]
../../../rtl/jx_fifo.v
jx_fifo_fv.sv
