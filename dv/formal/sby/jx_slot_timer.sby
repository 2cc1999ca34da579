[options]
mode prove

[engines]
abc pdr

[script]
read -formal -I. jx_defs.vh jx_sync_bit.v jx_slot_timer.v
read -formal -I. jx_slot_timer_fv.sv
prep -top jx_slot_timer_fv

[files]
../../../rtl/jx_defs.vh
../../../rtl/jx_sync_bit.v
../../../rtl/jx_slot_timer.v
jx_slot_timer_fv.sv
