// ============================================================================
// jx_ingress_sva.sv : ingress handshake, FIFO and event checks
// ============================================================================

`include "jx_defs.vh"

module jx_ingress_sva #(
    parameter integer P  = `JX_NUM_PORTS,
    parameter integer FW = `JX_FCN_W
) (
    input wire                      clk,
    input wire                      rst,
    input wire [     `JX_AXI_W-1:0] s_axis_tdata,
    input wire                      s_axis_tvalid,
    input wire                      s_axis_tready,
    input wire                      s_axis_tlast,
    input wire                      s_axis_tuser,
    input wire                      init_busy,
    input wire                      cfg_enable,
    input wire                      m_lookup_valid,
    input wire                      m_lookup_ready,
    input wire [   `JX_GROUP_W-1:0] m_lookup_group,
    input wire                      s_lookup_rsp_valid,
    input wire                      ib_free_valid,
    input wire                      ib_free_take,
    input wire                      m_ibw_valid,
    input wire                      m_ibw_ready,
    input wire [    `JX_CELL_W-1:0] m_ibw_cell,
    input wire [`JX_WORD_IDX_W-1:0] m_ibw_word,
    input wire [    `JX_WORD_W-1:0] m_ibw_data,
    input wire                      ib_enq_valid,
    input wire [     `JX_FCN_W-1:0] ib_enq_fcn,
    input wire [             P-1:0] ib_enq_fanout,
    input wire                      ib_rel_valid,
    input wire [    `JX_CELL_W-1:0] ib_rel_cell,
    input wire                      evt_valid,
    input wire                      evt_drop,
    input wire                      evt_pruned,
    // Internal
    input wire [               2:0] fifo_count,
    input wire                      fifo_s_ready,
    input wire                      first_beat,
    input wire                      fifo_m_valid,
    input wire                      pop,
    input wire                      lkq_push,
    input wire                      lkq_s_ready,
    input wire                      rspq_s_ready,
    input wire                      rspq_m_valid,
    input wire                      rsp_pop,
    input wire [               1:0] credit_reg,
    input wire                      cellq_push,
    input wire                      cellq_s_ready,
    input wire                      cellq_m_valid,
    input wire                      d0_go,
    input wire                      first_slot,
    input wire                      slot_taken,
    input wire [               2:0] holders,
    input wire                      spare_valid,
    input wire [    `JX_CELL_W-1:0] spare_cell,
    input wire                      freed,
    input wire [    `JX_CELL_W-1:0] freed_cell
);

  localparam int BEAT_DEPTH = 4;
  localparam int RSP_DEPTH = 3;
  localparam int HOLDERS = 6;
  localparam int RETURN_CYCLES = 3;

  // ==========================================================================
  // AXI4-Stream sink
  // ==========================================================================
  a_axis_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_axis_tvalid && !s_axis_tready && !init_busy ##1 !rst |-> s_axis_tvalid
      && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  // Ready is registered, so it follows the end of init_busy one cycle late
  a_tready_low_only_full :
  assert property (@(posedge clk) disable iff (rst)
      !s_axis_tready |-> init_busy || $past(init_busy) || (fifo_count == 3'(BEAT_DEPTH)));

  a_tready_room :
  assert property (@(posedge clk) disable iff (rst) s_axis_tready |-> fifo_s_ready);

  // ==========================================================================
  // Source handshakes
  // ==========================================================================
  a_ibw_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_ibw_valid && !m_ibw_ready ##1 !rst |-> m_ibw_valid && $stable(
      m_ibw_cell
  ) && $stable(
      m_ibw_word
  ) && $stable(
      m_ibw_data
  ));

  a_lookup_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_lookup_valid && !m_lookup_ready ##1 !rst |-> m_lookup_valid && $stable(
      m_lookup_group
  ));

  a_take_needs_free :
  assert property (@(posedge clk) disable iff (rst) ib_free_take |-> ib_free_valid);

  a_take_follows_first :
  assert property (@(posedge clk) disable iff (rst) ib_free_take |-> $past(pop && first_beat));

  a_take_not_reused :
  assert property (@(posedge clk) disable iff (rst) ib_free_take |-> !(slot_taken && !spare_valid));

  // ==========================================================================
  // Slots of dropped cells
  // ==========================================================================
  // A cell goes without a slot only when none is offered and either no
  // earlier cell of the port holds one that can still come back or the beat
  // FIFO is full
  a_no_slot_none_due :
  assert property (@(posedge clk) disable iff (rst)
      pop && first_beat && cfg_enable && !first_slot |-> !spare_valid && (fifo_count == 3'(BEAT_DEPTH)
      || (holders == 0 && !ib_rel_valid && !$past(ib_rel_valid) && !$past(ib_rel_valid, 2))));

  a_freed_kept :
  assert property (@(posedge clk) disable iff (rst)
      freed |=> (ib_rel_valid && (ib_rel_cell == $past(freed_cell)))
      || (spare_valid && (spare_cell == $past(freed_cell))));

  a_spare_not_released :
  assert property (@(posedge clk) disable iff (rst)
      ib_rel_valid |-> spare_valid && (spare_cell != ib_rel_cell));

  a_release_offered :
  assert property (@(posedge clk) disable iff (rst) ib_rel_valid |-> ##RETURN_CYCLES ib_free_valid);

  a_holders_bound :
  assert property (@(posedge clk) disable iff (rst) holders <= 3'(HOLDERS));

  // ==========================================================================
  // FIFOs
  // ==========================================================================
  a_beat_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) fifo_count <= 3'(BEAT_DEPTH));

  a_beat_no_underflow :
  assert property (@(posedge clk) disable iff (rst) pop |-> fifo_m_valid);

  a_lookup_no_overflow :
  assert property (@(posedge clk) disable iff (rst) lkq_push |-> lkq_s_ready);

  a_response_no_overflow :
  assert property (@(posedge clk) disable iff (rst) s_lookup_rsp_valid |-> rspq_s_ready);

  a_response_no_underflow :
  assert property (@(posedge clk) disable iff (rst) rsp_pop |-> rspq_m_valid);

  a_credit_no_wrap :
  assert property (@(posedge clk) disable iff (rst) lkq_push |-> credit_reg != 2'(RSP_DEPTH));

  a_cell_no_overflow :
  assert property (@(posedge clk) disable iff (rst) cellq_push |-> cellq_s_ready);

  a_cell_no_underflow :
  assert property (@(posedge clk) disable iff (rst) d0_go |-> cellq_m_valid);

  // ==========================================================================
  // Outcome per cell
  // ==========================================================================
  a_enq_or_release :
  assert property (@(posedge clk) disable iff (rst) !(ib_enq_valid && ib_rel_valid));

  a_enq_event :
  assert property (@(posedge clk) disable iff (rst) ib_enq_valid |-> evt_valid && !evt_drop);

  a_release_event :
  assert property (@(posedge clk) disable iff (rst) ib_rel_valid |-> evt_valid && evt_drop);

  a_pruned_admitted :
  assert property (@(posedge clk) disable iff (rst) evt_valid && evt_pruned |-> !evt_drop);

  a_enq_fanout :
  assert property (@(posedge clk) disable iff (rst)
      ib_enq_valid |-> (ib_enq_fanout != '0) && (FW'($countones(
      ib_enq_fanout
  )) <= ib_enq_fcn));

endmodule

bind jx_ingress jx_ingress_sva u_sva (
    .clk               (clk),
    .rst               (rst),
    .s_axis_tdata      (s_axis_tdata),
    .s_axis_tvalid     (s_axis_tvalid),
    .s_axis_tready     (s_axis_tready),
    .s_axis_tlast      (s_axis_tlast),
    .s_axis_tuser      (s_axis_tuser),
    .init_busy         (init_busy),
    .cfg_enable        (cfg_enable),
    .m_lookup_valid    (m_lookup_valid),
    .m_lookup_ready    (m_lookup_ready),
    .m_lookup_group    (m_lookup_group),
    .s_lookup_rsp_valid(s_lookup_rsp_valid),
    .ib_free_valid     (ib_free_valid),
    .ib_free_take      (ib_free_take),
    .m_ibw_valid       (m_ibw_valid),
    .m_ibw_ready       (m_ibw_ready),
    .m_ibw_cell        (m_ibw_cell),
    .m_ibw_word        (m_ibw_word),
    .m_ibw_data        (m_ibw_data),
    .ib_enq_valid      (ib_enq_valid),
    .ib_enq_fcn        (ib_enq_fcn),
    .ib_enq_fanout     (ib_enq_fanout),
    .ib_rel_valid      (ib_rel_valid),
    .ib_rel_cell       (ib_rel_cell),
    .evt_valid         (evt_valid),
    .evt_drop          (evt_drop),
    .evt_pruned        (evt_pruned),
    .fifo_count        (fifo_count),
    .fifo_s_ready      (fifo_s_ready),
    .first_beat        (first),
    .fifo_m_valid      (fifo_m_valid),
    .pop               (pop),
    .lkq_push          (lkq_push),
    .lkq_s_ready       (lkq_s_ready),
    .rspq_s_ready      (rspq_s_ready),
    .rspq_m_valid      (rspq_m_valid),
    .rsp_pop           (rsp_pop),
    .credit_reg        (credit_reg),
    .cellq_push        (cellq_push),
    .cellq_s_ready     (cellq_s_ready),
    .cellq_m_valid     (cellq_m_valid),
    .d0_go             (d0_go),
    .first_slot        (first_slot),
    .slot_taken        (slot_taken),
    .holders           (holders_reg),
    .spare_valid       (spare_valid_reg),
    .spare_cell        (spare_cell_reg),
    .freed             (freed),
    .freed_cell        (d1_cell_reg)
);
