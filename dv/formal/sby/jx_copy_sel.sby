[options]
mode bmc
depth 15

[engines]
smtbmc boolector

[script]
read -formal -DJX_NUM_PORTS=4 -I. jx_sc_grid.v jx_copy_sel_seg.v jx_copy_sel_tail.v jx_copy_sel.v
read -formal -DJX_NUM_PORTS=4 -I. jx_fv_phase.sv jx_copy_sel_fv.sv
prep -top jx_copy_sel_fv
setundef -undriven -anyseq
setundef -anyseq

[files]
../../../rtl/jx_defs.vh
../../../rtl/jx_sc_grid.v
../../../rtl/jx_copy_sel_seg.v
../../../rtl/jx_copy_sel_tail.v
../../../rtl/jx_copy_sel.v
jx_fv_phase.sv
jx_copy_sel_fv.sv
