// ============================================================================
// jx_top_mon.sv : scheduling observer bound into jx_top
// ============================================================================

`include "jx_defs.vh"

module jx_top_mon #(
    parameter integer P  = `JX_NUM_PORTS,
    parameter integer PW = `JX_PORT_W,
    parameter integer FW = `JX_FCN_W,
    parameter integer QW = `JX_QUEUE_W,
    parameter integer NQ = `JX_NUM_QUEUES,
    parameter integer SW = `JX_SEQ_W
) (
    input wire clk,
    input wire rst,

    // Timing grid
    input wire                      sc_start,
    input wire [   `JX_PHASE_W-1:0] sc_phase,
    input wire                      sc_second,
    input wire                      slot_start,
    input wire [`JX_SC_COUNT_W-1:0] sc_count,

    // Enqueues
    input wire [   P-1:0] ib_enq_valid,
    input wire [   P-1:0] ib_enq_class,
    input wire [P*FW-1:0] ib_enq_fcn,
    input wire [ P*P-1:0] ib_enq_fanout,
    input wire [   P-1:0] sel_enq_valid,
    input wire [P*QW-1:0] sel_enq_queue,
    input wire [P*NQ-1:0] queue_aged,
    input wire [P*16-1:0] ib_count,
    input wire [ P*2-1:0] xoff,

    // Ingress events
    input wire [           P-1:0] ing_evt_valid,
    input wire [           P-1:0] ing_evt_class,
    input wire [           P-1:0] ing_evt_drop,
    input wire [P*`JX_DROP_W-1:0] ing_evt_reason,
    input wire [           P-1:0] ing_evt_pruned,

    // Copy decision
    input wire [   P-1:0] dec_valid,
    input wire [P*QW-1:0] dec_queue,
    input wire [P*FW-1:0] dec_offset,
    input wire [  PW-1:0] dec_ptr,
    input wire [   P-1:0] dec_avail,
    input wire [  FW-1:0] dec_total,
    input wire            sel_evt_hold,
    input wire [   P-1:0] alloc_unused,

    // Copies
    input wire [   P-1:0] cp_valid,
    input wire [P*PW-1:0] cp_output,
    input wire [   P-1:0] cp_class,
    input wire [P*PW-1:0] cp_input,
    input wire [P*SW-1:0] cp_seq,

    // Match and credits
    input wire [   P-1:0] gnt_valid,
    input wire [P*PW-1:0] gnt_output,
    input wire [   P-1:0] gnt_class,
    input wire [   P-1:0] out_valid,
    input wire [P*PW-1:0] out_src,
    input wire [   P-1:0] out_class,
    input wire [P*NQ-1:0] reserve_ok,
    input wire [P*NQ-1:0] head_aged,
    input wire [P*NQ-1:0] head_hold,
    input wire [  NQ-1:0] order_hold,
    input wire [   P-1:0] cr_valid,
    input wire [   P-1:0] cr_class,

    // Delivery flags and loss skips
    input wire [P-1:0] dl_valid,
    input wire [P-1:0] dl_anon,
    input wire [P-1:0] dl_word_valid,
    input wire [P-1:0] dl_word_kill,
    input wire [P-1:0] mb_fatal,
    input wire [P-1:0] out_evt_loss,

    // Fatal events of the input buffers
    input wire [P*`JX_IB_FATAL_CHECKS-1:0] ib_fatal_hit,

    // Downstream credit loads
    input wire [   P-1:0] cfg_credit_load,
    input wire [P*16-1:0] cfg_credit_value,

    // Core reset and the port handshakes as the units see them
    input wire         core_rst,
    input wire [P-1:0] ingress_tvalid,
    input wire [P-1:0] ingress_tready,
    input wire [P-1:0] egress_tvalid,
    input wire [P-1:0] egress_tready
);

  // --------------------------------------------------------------------------
  // DPI reports
  // --------------------------------------------------------------------------
  import "DPI-C" function void jx_mon_sc(
    input bit [`JX_SC_COUNT_W-1:0] count,
    input bit second,
    input bit [P-1:0] d_valid,
    input bit [P*QW-1:0] d_queue,
    input bit [P*FW-1:0] d_offset,
    input bit [PW-1:0] d_ptr,
    input bit [P-1:0] d_avail,
    input bit [FW-1:0] d_total,
    input bit [P-1:0] unused,
    input bit [P-1:0] c_valid,
    input bit [P*PW-1:0] c_output,
    input bit [P-1:0] c_class,
    input bit [P*PW-1:0] c_input,
    input bit [P*SW-1:0] c_seq,
    input bit [P-1:0] g_valid,
    input bit [P*PW-1:0] g_output,
    input bit [P-1:0] g_class,
    input bit [P-1:0] o_valid,
    input bit [P*PW-1:0] o_src,
    input bit [P-1:0] o_class,
    input bit [P*NQ-1:0] r_ok,
    input bit [P*NQ-1:0] aged,
    input bit [P*NQ-1:0] h_aged
  );

  import "DPI-C" function void jx_mon_hold(
    input bit [  NQ-1:0] hold,
    input bit [P*NQ-1:0] heads
  );

  import "DPI-C" function void jx_mon_cycle(
    input bit in_reset,
    input bit [`JX_PHASE_W-1:0] phase,
    input bit slot,
    input bit hold,
    input bit [P-1:0] e_valid,
    input bit [P-1:0] e_class,
    input bit [P*FW-1:0] e_fcn,
    input bit [P*P-1:0] e_fanout,
    input bit [P-1:0] s_valid,
    input bit [P*QW-1:0] s_queue,
    input bit [P-1:0] i_valid,
    input bit [P-1:0] i_class,
    input bit [P-1:0] i_drop,
    input bit [P*`JX_DROP_W-1:0] i_reason,
    input bit [P-1:0] i_pruned,
    input bit [P-1:0] r_valid,
    input bit [P-1:0] r_class,
    input bit [P*16-1:0] stored,
    input bit [P*2-1:0] xoff_now
  );

  import "DPI-C" function void jx_mon_flags(
    input bit [P-1:0] anon,
    input bit [P-1:0] kill,
    input bit [P-1:0] fatal,
    input bit [P-1:0] loss
  );

  import "DPI-C" function void jx_mon_ib_fatal(input bit [P*`JX_IB_FATAL_CHECKS-1:0] hit);

  import "DPI-C" function void jx_mon_credit(
    input bit [P-1:0] load,
    input bit [P*16-1:0] value
  );

  import "DPI-C" function void jx_mon_port_reset(
    input bit in_reset,
    input bit [P-1:0] in_valid,
    input bit [P-1:0] in_ready,
    input bit [P-1:0] eg_valid,
    input bit [P-1:0] eg_ready
  );

  // The scheduling-cycle report goes first, so that events of the first
  // cycle of an SC are filed under that SC.
  always @(posedge clk) begin
    if (!rst && sc_start) begin
      jx_mon_sc(sc_count, sc_second, dec_valid, dec_queue, dec_offset, dec_ptr, dec_avail,
                dec_total, alloc_unused, cp_valid, cp_output, cp_class, cp_input, cp_seq, gnt_valid,
                gnt_output, gnt_class, out_valid, out_src, out_class, reserve_ok, queue_aged,
                head_aged);
    end
    if (!rst && sc_phase == 3'd2) jx_mon_hold(order_hold, head_hold);
    jx_mon_cycle(rst, sc_phase, slot_start, sel_evt_hold, ib_enq_valid, ib_enq_class, ib_enq_fcn,
                 ib_enq_fanout, sel_enq_valid, sel_enq_queue, ing_evt_valid, ing_evt_class,
                 ing_evt_drop, ing_evt_reason, ing_evt_pruned, cr_valid, cr_class, ib_count, xoff);
    if (!rst && |{dl_valid & dl_anon, dl_word_valid & dl_word_kill, mb_fatal, out_evt_loss}) begin
      jx_mon_flags(dl_valid & dl_anon, dl_word_valid & dl_word_kill, mb_fatal, out_evt_loss);
    end
    if (!rst && |cfg_credit_load) jx_mon_credit(cfg_credit_load, cfg_credit_value);
    if (!rst && |ib_fatal_hit) jx_mon_ib_fatal(ib_fatal_hit);
    jx_mon_port_reset(core_rst, ingress_tvalid, ingress_tready, egress_tvalid, egress_tready);
  end

  // --------------------------------------------------------------------------
  // Grid and match invariants
  // --------------------------------------------------------------------------
  function automatic integer popcount(input [P-1:0] v);
    integer k;
    popcount = 0;
    for (k = 0; k < P; k = k + 1) popcount = popcount + v[k];
  endfunction

  function automatic bit output_granted_twice(input [P-1:0] g_valid, input [P*PW-1:0] g_output,
                                              input [P-1:0] g_class);
    integer a;
    integer b;
    output_granted_twice = 1'b0;
    for (a = 0; a < P; a = a + 1) begin
      for (b = a + 1; b < P; b = b + 1) begin
        if (g_valid[a] && g_valid[b] && g_output[a*PW+:PW] == g_output[b*PW+:PW]) begin
          output_granted_twice = 1'b1;
        end
      end
    end
  endfunction

  mon_phase_step :
  assert property (@(posedge clk) disable iff (rst) (sc_phase < 3'd5) |=> (sc_phase == $past(
      sc_phase
  ) + 3'd1) && !sc_start);

  mon_phase_wrap :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> (sc_phase == 3'd0));

  mon_fanout_sum :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> (dec_total <= P));

  mon_one_grant_per_output :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> !output_granted_twice(
      gnt_valid, gnt_output, gnt_class
  ));

  function automatic bit [NQ-1:0] any_head_hold(input [P*NQ-1:0] heads);
    integer m;
    any_head_hold = {NQ{1'b0}};
    for (m = 0; m < P; m = m + 1) any_head_hold = any_head_hold | heads[m*NQ+:NQ];
  endfunction

  mon_order_hold_any_buffer :
  assert property (@(posedge clk) disable iff (rst) order_hold == any_head_hold(head_hold));

  mon_copies_within_total :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> (popcount(cp_valid) <= P));

  // --------------------------------------------------------------------------
  // No unit handshake in core reset
  // --------------------------------------------------------------------------
  mon_no_ingress_beat_in_reset :
  assert property (@(posedge clk) core_rst |-> !(|(ingress_tvalid & ingress_tready)));

  mon_no_egress_beat_in_reset :
  assert property (@(posedge clk) core_rst |-> !(|(egress_tvalid & egress_tready)));

endmodule

bind jx_top jx_top_mon u_top_mon (
    .clk             (clk),
    .rst             (unit_rst_reg[RST_SLOT_TIMER]),
    .sc_start        (sc_start),
    .sc_phase        (sc_phase),
    .sc_second       (sc_second),
    .slot_start      (slot_start),
    .sc_count        (sc_count),
    .ib_enq_valid    (ib_enq_valid),
    .ib_enq_class    (ib_enq_class),
    .ib_enq_fcn      (ib_enq_fcn),
    .ib_enq_fanout   (ib_enq_fanout),
    .sel_enq_valid   (sel_enq_valid),
    .sel_enq_queue   (sel_enq_queue),
    .queue_aged      (queue_aged),
    .ib_count        (ib_count),
    .xoff            (xoff),
    .ing_evt_valid   (ing_evt_valid),
    .ing_evt_class   (ing_evt_class),
    .ing_evt_drop    (ing_evt_drop),
    .ing_evt_reason  (ing_evt_reason),
    .ing_evt_pruned  (ing_evt_pruned),
    .dec_valid       (dec_valid),
    .dec_queue       (dec_queue),
    .dec_offset      (dec_offset),
    .dec_ptr         (dec_ptr),
    .dec_avail       (dec_avail),
    .dec_total       (dec_total),
    .sel_evt_hold    (sel_evt_hold),
    .alloc_unused    (alloc_unused),
    .cp_valid        (cp_valid),
    .cp_output       (cp_output),
    .cp_class        (cp_class),
    .cp_input        (cp_input),
    .cp_seq          (cp_seq),
    .gnt_valid       (gnt_valid),
    .gnt_output      (gnt_output),
    .gnt_class       (gnt_class),
    .out_valid       (out_valid),
    .out_src         (out_src),
    .out_class       (out_class),
    .reserve_ok      (reserve_ok),
    .head_aged       (head_aged),
    .head_hold       (head_hold),
    .order_hold      (order_hold),
    .cr_valid        (cr_valid),
    .cr_class        (cr_class),
    .dl_valid        (dl_valid),
    .dl_anon         (dl_anon),
    .dl_word_valid   (dl_word_valid),
    .dl_word_kill    (dl_word_kill),
    .mb_fatal        (mb_fatal),
    .out_evt_loss    (out_evt_loss),
    .ib_fatal_hit    (ib_fatal_hit),
    .cfg_credit_load (cfg_credit_load),
    .cfg_credit_value(cfg_credit_value),
    .core_rst        (rst),
    .ingress_tvalid  (ingress_tvalid),
    .ingress_tready  (ingress_tready),
    .egress_tvalid   (egress_tvalid),
    .egress_tready   (egress_tready)
);
