// ============================================================================
// jx_slot_timer_sva.sv : slot timer grid and realignment checks
// ============================================================================

`include "jx_defs.vh"

module jx_slot_timer_sva (
    input wire                      clk,
    input wire                      rst,
    // Mirrored ports that no check reads
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                      slot_sync_async,
    input wire                      cfg_auto_realign,
    input wire [               3:0] cfg_realign_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                      cfg_lock_req,
    input wire                      sc_start,
    input wire [   `JX_PHASE_W-1:0] sc_phase,
    input wire                      sc_second,
    input wire                      slot_start,
    input wire [`JX_SC_COUNT_W-1:0] sc_count,
    input wire [   `JX_PHASE_W-1:0] sc_phase_next,
    input wire                      sc_second_next,
    input wire                      locked,
    input wire                      evt_misaligned,
    input wire                      evt_stretch,
    input wire [               3:0] idle_left_reg
);

  localparam logic [`JX_PHASE_W-1:0] PHASE_IDLE = 3'd6;

  logic rst_past;

  always_ff @(posedge clk) rst_past <= rst;

  // ==========================================================================
  // Phase walk
  // ==========================================================================
  a_start_is_phase0 :
  assert property (@(posedge clk) disable iff (rst) sc_start == (sc_phase == 3'd0));

  a_phase_range :
  assert property (@(posedge clk) disable iff (rst) sc_phase <= PHASE_IDLE);

  // Full SC after every start, never shortened
  a_sc_full :
  assert property (@(posedge clk) disable iff (rst)
      sc_start |=> sc_phase == 3'd1 ##1 sc_phase == 3'd2 ##1 sc_phase == 3'd3
      ##1 sc_phase == 3'd4 ##1 sc_phase == 3'd5);

  a_after_last :
  assert property (@(posedge clk) disable iff (rst)
      sc_phase == 3'd5 |=> sc_start || sc_phase == PHASE_IDLE);

  a_after_idle :
  assert property (@(posedge clk) disable iff (rst)
      sc_phase == PHASE_IDLE |=> sc_start || sc_phase == PHASE_IDLE);

  // Stretch bounded by one slot
  a_idle_bound :
  assert property (@(posedge clk) disable iff (rst)
      sc_phase == PHASE_IDLE |-> idle_left_reg <= 4'd10);

  // Stretch only with its event
  a_stretch_event :
  assert property (@(posedge clk) disable iff (rst) evt_stretch == (sc_phase == PHASE_IDLE && $past(
      sc_phase
  ) == 3'd5));

  // ==========================================================================
  // Slot and count
  // ==========================================================================
  a_slot_start :
  assert property (@(posedge clk) disable iff (rst) slot_start == (sc_start && !sc_second));

  a_second_toggles :
  assert property (@(posedge clk) disable iff (rst || rst_past) sc_start |-> sc_second != $past(
      sc_second
  ));

  a_second_holds :
  assert property (@(posedge clk) disable iff (rst || rst_past) !sc_start |-> sc_second == $past(
      sc_second
  ));

  a_count_steps :
  assert property (@(posedge clk) disable iff (rst || rst_past) sc_count == $past(
      sc_count
  ) + 16'(sc_start));

  a_first_after_reset :
  assert property (@(posedge clk) rst_past && !rst |-> slot_start && sc_count == '0);

  // ==========================================================================
  // Grid one cycle ahead
  // ==========================================================================
  a_phase_ahead :
  assert property (@(posedge clk) disable iff (rst || rst_past) sc_phase == $past(sc_phase_next));

  a_second_ahead :
  assert property (@(posedge clk) disable iff (rst || rst_past) sc_second == $past(sc_second_next));

  a_second_cycle_after_reset :
  assert property (@(posedge clk) rst_past && !rst |-> sc_phase_next == 3'd1 && !sc_second_next);

  // ==========================================================================
  // Events
  // ==========================================================================
  a_misaligned_pulse :
  assert property (@(posedge clk) disable iff (rst) evt_misaligned |=> !evt_misaligned);

  // The status passes the output stage, so it clears in the second cycle
  a_lock_clear :
  assert property (@(posedge clk) disable iff (rst) cfg_lock_req |=> ##1 !locked);

endmodule

bind jx_slot_timer jx_slot_timer_sva u_sva (
    .clk              (clk),
    .rst              (rst),
    .slot_sync_async  (slot_sync_async),
    .cfg_lock_req     (cfg_lock_req),
    .cfg_auto_realign (cfg_auto_realign),
    .cfg_realign_count(cfg_realign_count),
    .sc_start         (sc_start),
    .sc_phase         (sc_phase),
    .sc_second        (sc_second),
    .slot_start       (slot_start),
    .sc_count         (sc_count),
    .sc_phase_next    (sc_phase_next),
    .sc_second_next   (sc_second_next),
    .locked           (locked),
    .evt_misaligned   (evt_misaligned),
    .evt_stretch      (evt_stretch),
    .idle_left_reg    (idle_left_reg)
);
