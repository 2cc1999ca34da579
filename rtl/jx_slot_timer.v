// ============================================================================
// jx_slot_timer.v : slot and scheduling-cycle timer with slot-sync lock
// ============================================================================

`include "jx_defs.vh"

module jx_slot_timer (
    input wire clk,
    input wire rst,

    // Slot sync, asynchronous
    input wire slot_sync_async,

    // Configuration
    input wire       cfg_lock_req,
    input wire       cfg_auto_realign,
    input wire [3:0] cfg_realign_count,

    // Timing grid
    output wire                      sc_start,
    output wire [   `JX_PHASE_W-1:0] sc_phase,
    output wire                      sc_second,
    output wire                      slot_start,
    output wire [`JX_SC_COUNT_W-1:0] sc_count,

    // Grid of the next cycle, for the unit phase registers
    output wire [`JX_PHASE_W-1:0] sc_phase_next,
    output wire                   sc_second_next,

    // Status and events
    output wire locked,
    output wire evt_misaligned,
    output wire evt_stretch
);

  localparam integer PHASE_W = `JX_PHASE_W;
  localparam integer COUNT_W = `JX_SC_COUNT_W;
  localparam integer POS_W = 4;
  localparam integer REALIGN_W = 4;

  localparam [PHASE_W-1:0] PHASE_FIRST = {PHASE_W{1'b0}};
  localparam [PHASE_W-1:0] PHASE_SECOND = 3'd1;
  localparam [PHASE_W-1:0] PHASE_LAST = 3'd5;
  // Phase of the extra cycles of a stretched SC
  localparam [PHASE_W-1:0] PHASE_IDLE = 3'd6;
  localparam [POS_W-1:0] POS_SECOND = 4'd6;
  localparam [POS_W-1:0] POS_LATE = 4'd1;
  localparam [POS_W-1:0] POS_EARLY = 4'd11;

  // --------------------------------------------------------------------------
  // Slot-sync edge detect
  // --------------------------------------------------------------------------
  wire sync_level;
  reg  sync_prev_reg;
  wire sync_pulse;

  // The chain and the previous level reset high, so an input that is already
  // high when the reset ends gives no edge until it falls and rises again.
  jx_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b1)
  ) u_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(slot_sync_async),
      .sync_out(sync_level)
  );

  always @(posedge clk) begin
    if (rst) sync_prev_reg <= 1'b1;
    else sync_prev_reg <= sync_level;
  end

  assign sync_pulse = sync_level & ~sync_prev_reg;

  // --------------------------------------------------------------------------
  // Grid state
  // --------------------------------------------------------------------------
  // The state runs one cycle ahead of the grid at the outputs, so every unit
  // can load its own phase register from it.
  reg  [  PHASE_W-1:0] phase_reg;
  reg  [  PHASE_W-1:0] phase_next;
  reg                  second_reg;
  reg                  second_next;
  reg  [  COUNT_W-1:0] count_reg;
  reg  [  COUNT_W-1:0] count_next;
  reg                  start_reg;
  reg                  start_next;
  reg  [    POS_W-1:0] idle_left_reg;
  reg  [    POS_W-1:0] idle_left_next;

  // Realignment state
  reg                  pending_reg;
  reg                  pending_next;
  reg  [    POS_W-1:0] pending_len_reg;
  reg  [    POS_W-1:0] pending_len_next;
  reg                  armed_reg;
  reg                  armed_next;
  reg                  locked_reg;
  reg                  locked_next;
  reg  [REALIGN_W-1:0] miss_run_reg;
  reg  [REALIGN_W-1:0] miss_run_next;
  reg                  misaligned_reg;
  reg                  misaligned_next;
  reg                  stretch_reg;
  reg                  stretch_next;
  reg                  lock_on_end_reg;
  reg                  lock_on_end_next;

  // The slot position of the pulse is also the number of idle cycles that
  // move the next slot start to exactly 12 cycles after the pulse.
  wire [    POS_W-1:0] pos;
  wire                 in_idle;
  wire                 pulse_seen;
  wire                 pos_aligned;
  wire                 lock_pulse;
  wire                 checked_pulse;
  wire                 miss_pulse;
  wire [  REALIGN_W:0] miss_run_inc;
  wire                 realign_due;
  wire                 realign_now;
  wire                 lock_now;
  wire                 stretch_go;
  wire [    POS_W-1:0] stretch_len;

  assign pos           = (second_reg ? POS_SECOND : {POS_W{1'b0}}) + {1'b0, phase_reg};
  assign in_idle       = (phase_reg == PHASE_IDLE);
  assign pulse_seen    = sync_pulse & ~in_idle & ~pending_reg;
  assign pos_aligned   = (pos == {POS_W{1'b0}}) | (pos == POS_LATE) | (pos == POS_EARLY);
  assign lock_pulse    = pulse_seen & armed_reg;
  assign checked_pulse = pulse_seen & ~armed_reg;
  assign miss_pulse    = checked_pulse & ~pos_aligned;
  assign miss_run_inc  = {1'b0, miss_run_reg} + 1'b1;
  assign realign_due   = cfg_auto_realign & (miss_run_inc >= {1'b0, cfg_realign_count});

  // Lock aligns exactly, a due realignment too
  assign lock_now      = lock_pulse & (pos != {POS_W{1'b0}});
  assign realign_now   = lock_now | (miss_pulse & realign_due);
  assign stretch_go    = realign_now | pending_reg;
  assign stretch_len   = pending_reg ? pending_len_reg : pos;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always @(*) begin
    phase_next       = phase_reg;
    second_next      = second_reg;
    count_next       = count_reg;
    start_next       = 1'b0;
    idle_left_next   = idle_left_reg;
    pending_next     = pending_reg;
    pending_len_next = pending_len_reg;
    armed_next       = armed_reg;
    locked_next      = locked_reg;
    miss_run_next    = miss_run_reg;
    misaligned_next  = miss_pulse;
    stretch_next     = 1'b0;
    lock_on_end_next = lock_on_end_reg;

    // Pulse classification
    if (lock_pulse) begin
      armed_next    = 1'b0;
      miss_run_next = {REALIGN_W{1'b0}};
      if (!lock_now) locked_next = 1'b1;
    end else if (checked_pulse) begin
      if (pos_aligned || realign_now) miss_run_next = {REALIGN_W{1'b0}};
      else if (miss_run_reg != {REALIGN_W{1'b1}}) miss_run_next = miss_run_inc[REALIGN_W-1:0];
    end
    if (realign_now) lock_on_end_next = 1'b1;

    // Lock request restarts the lock
    if (cfg_lock_req) begin
      armed_next       = 1'b1;
      locked_next      = 1'b0;
      lock_on_end_next = 1'b0;
      miss_run_next    = {REALIGN_W{1'b0}};
    end

    // Phase walk
    if (phase_reg == PHASE_LAST) begin
      if (stretch_go) begin
        phase_next     = PHASE_IDLE;
        idle_left_next = stretch_len - 1'b1;
        pending_next   = 1'b0;
        stretch_next   = 1'b1;
      end else begin
        phase_next  = PHASE_FIRST;
        second_next = ~second_reg;
        count_next  = count_reg + 1'b1;
        start_next  = 1'b1;
      end
    end else if (in_idle) begin
      if (idle_left_reg == {POS_W{1'b0}}) begin
        phase_next       = PHASE_FIRST;
        second_next      = ~second_reg;
        count_next       = count_reg + 1'b1;
        start_next       = 1'b1;
        lock_on_end_next = 1'b0;
        if (lock_on_end_reg && !cfg_lock_req) locked_next = 1'b1;
      end else begin
        idle_left_next = idle_left_reg - 1'b1;
      end
    end else begin
      phase_next = phase_reg + 1'b1;
      if (realign_now) begin
        pending_next     = 1'b1;
        pending_len_next = pos;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  // The state leaves reset in the second cycle of SC 0, because the output
  // stage holds the first.
  always @(posedge clk) begin
    if (rst) begin
      phase_reg       <= PHASE_SECOND;
      second_reg      <= 1'b0;
      count_reg       <= {COUNT_W{1'b0}};
      start_reg       <= 1'b0;
      idle_left_reg   <= {POS_W{1'b0}};
      pending_reg     <= 1'b0;
      pending_len_reg <= {POS_W{1'b0}};
      armed_reg       <= 1'b0;
      locked_reg      <= 1'b0;
      miss_run_reg    <= {REALIGN_W{1'b0}};
      misaligned_reg  <= 1'b0;
      stretch_reg     <= 1'b0;
      lock_on_end_reg <= 1'b0;
    end else begin
      phase_reg       <= phase_next;
      second_reg      <= second_next;
      count_reg       <= count_next;
      start_reg       <= start_next;
      idle_left_reg   <= idle_left_next;
      pending_reg     <= pending_next;
      pending_len_reg <= pending_len_next;
      armed_reg       <= armed_next;
      locked_reg      <= locked_next;
      miss_run_reg    <= miss_run_next;
      misaligned_reg  <= misaligned_next;
      stretch_reg     <= stretch_next;
      lock_on_end_reg <= lock_on_end_next;
    end
  end

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  // The grid leaves reset at the start of SC 0, the first SC of a slot.
  reg [PHASE_W-1:0] out_phase_reg;
  reg               out_second_reg;
  reg [COUNT_W-1:0] out_count_reg;
  reg               out_start_reg;
  reg               out_slot_start_reg;
  reg               out_locked_reg;
  reg               out_misaligned_reg;
  reg               out_stretch_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_phase_reg      <= PHASE_FIRST;
      out_second_reg     <= 1'b0;
      out_count_reg      <= {COUNT_W{1'b0}};
      out_start_reg      <= 1'b1;
      out_slot_start_reg <= 1'b1;
      out_locked_reg     <= 1'b0;
      out_misaligned_reg <= 1'b0;
      out_stretch_reg    <= 1'b0;
    end else begin
      out_phase_reg      <= phase_reg;
      out_second_reg     <= second_reg;
      out_count_reg      <= count_reg;
      out_start_reg      <= start_reg;
      out_slot_start_reg <= start_reg & ~second_reg;
      out_locked_reg     <= locked_reg;
      out_misaligned_reg <= misaligned_reg;
      out_stretch_reg    <= stretch_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign sc_start       = out_start_reg;
  assign sc_phase       = out_phase_reg;
  assign sc_second      = out_second_reg;
  assign slot_start     = out_slot_start_reg;
  assign sc_count       = out_count_reg;
  assign sc_phase_next  = phase_reg;
  assign sc_second_next = second_reg;
  assign locked         = out_locked_reg;
  assign evt_misaligned = out_misaligned_reg;
  assign evt_stretch    = out_stretch_reg;

endmodule
