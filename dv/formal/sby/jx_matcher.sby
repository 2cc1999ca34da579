[options]
mode bmc
# The first match with requests is M(1). Depth 32 reaches the landing of
# M(4), the first match whose reserve pick follows a pointer that a reserved
# grant moved while the buffer it passed was eligible again.
depth 32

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
