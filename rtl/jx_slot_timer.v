// ============================================================================
// jx_slot_timer.v : slot and scheduling-cycle timer with slot-sync lock
// ============================================================================

`include "jx_defs.vh"

module jx_slot_timer (
    input  wire                      clk,
    input  wire                      rst,

    // Slot sync, asynchronous
    input  wire                      slot_sync_async,

    // Configuration
    input  wire                      cfg_lock_req,
    input  wire                      cfg_auto_realign,
    input  wire [               3:0] cfg_realign_count,

    // Timing grid
    output wire                      sc_start,
    output wire [    `JX_PHASE_W-1:0] sc_phase,
    output wire                      sc_second,
    output wire                      slot_start,
    output wire [`JX_SC_COUNT_W-1:0] sc_count,

    // Status and events
    output wire                      locked,
    output wire                      evt_misaligned,
    output wire                      evt_stretch
);

  assign sc_start       = 1'b0;
  assign sc_phase       = {`JX_PHASE_W{1'b0}};
  assign sc_second      = 1'b0;
  assign slot_start     = 1'b0;
  assign sc_count       = {`JX_SC_COUNT_W{1'b0}};
  assign locked         = 1'b0;
  assign evt_misaligned = 1'b0;
  assign evt_stretch    = 1'b0;

endmodule
