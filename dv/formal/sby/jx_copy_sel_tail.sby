[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read -formal -DJX_NUM_PORTS=4 -I. jx_copy_sel_tail.v
read -formal -DJX_NUM_PORTS=4 -I. jx_copy_sel_tail_fv.sv
prep -top jx_copy_sel_tail_fv

[files]
../../../rtl/jx_defs.vh
../../../rtl/jx_copy_sel_tail.v
jx_copy_sel_tail_fv.sv
