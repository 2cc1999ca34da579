[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -DJX_NUM_PORTS=4 -DJX_EPOCH_W=1 -I. jx_sc_grid.v jx_sp_ram.v jx_tp_ram.v jx_word_dec.v jx_secded_enc.v jx_secded_dec.v jx_output_list.v jx_output_loss.v jx_output.v jx_fv_phase.sv jx_reseq_fv.sv --top jx_reseq_fv
prep -top jx_reseq_fv
cutpoint w:u_dut.bank_rdata*
setundef -undriven -zero
techmap t:$shiftx
setundef -anyseq
opt_clean

[files]
../../../rtl/jx_defs.vh
../../../rtl/jx_order_defs.vh
../../../rtl/jx_sc_grid.v
../../../rtl/jx_sp_ram.v
../../../rtl/jx_tp_ram.v
../../../rtl/jx_word_dec.v
../../../rtl/jx_secded_enc.v
../../../rtl/jx_secded_dec.v
../../../rtl/jx_output_list.v
../../../rtl/jx_output_loss.v
../../../rtl/jx_output.v
jx_fv_phase.sv
jx_reseq_fv.sv
