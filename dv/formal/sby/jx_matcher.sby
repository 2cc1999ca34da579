[options]
mode bmc
depth 15

[engines]
abc bmc3

[script]
read -formal -DJX_NUM_PORTS=4 -I. jx_sc_grid.v jx_matcher.v
read -formal -DJX_NUM_PORTS=4 -DJX_FV_NO_STRETCH -I. jx_fv_phase.sv jx_matcher_fv.sv
prep -top jx_matcher_fv

[files]
../../../rtl/jx_defs.vh
../../../rtl/jx_sc_grid.v
../../../rtl/jx_matcher.v
jx_fv_phase.sv
jx_matcher_fv.sv
