+define+JX_NUM_PORTS=4
+incdir+rtl
rtl/jx_secded_enc.v
rtl/jx_secded_dec.v
rtl/jx_word_enc.v
rtl/jx_word_dec.v
rtl/jx_sp_ram.v
rtl/jx_tp_ram.v
rtl/jx_fifo.v
rtl/jx_sync_bit.v
rtl/jx_reset_sync.v
rtl/jx_slot_timer.v
rtl/jx_sc_grid.v
rtl/jx_ctrl_apb.v
rtl/jx_ctrl_regs.v
rtl/jx_popcount.v
rtl/jx_ctrl_evt.v
rtl/jx_ctrl.v
rtl/jx_group_table.v
rtl/jx_ingress.v
rtl/jx_ibm.v
rtl/jx_cong.v
rtl/jx_copy_sel_seg.v
rtl/jx_copy_sel_tail.v
rtl/jx_copy_sel.v
rtl/jx_alloc.v
rtl/jx_mid_buf.v
rtl/jx_matcher.v
rtl/jx_output_list.v
rtl/jx_output_loss.v
rtl/jx_output.v
rtl/jx_egress.v
rtl/jx_top.v
