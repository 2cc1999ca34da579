// ============================================================================
// jx_slot_timer_fv.sv : formal wrapper of the slot timer
// ============================================================================

`include "jx_defs.vh"

module jx_slot_timer_fv (
    input wire       clk,
    input wire       rst,
    input wire       slot_sync_async,
    input wire       cfg_lock_req,
    input wire       cfg_auto_realign,
    input wire [3:0] cfg_realign_count
);

  localparam integer GAP_W = 5;
  localparam [GAP_W-1:0] SC_MIN = 5'd6;
  localparam [GAP_W-1:0] SC_MAX = 5'd17;
  localparam [`JX_PHASE_W-1:0] PHASE_IDLE = `JX_PHASE_IDLE;

  wire                      sc_start;
  wire [   `JX_PHASE_W-1:0] sc_phase;
  wire                      sc_second;
  wire                      slot_start;
  wire [`JX_SC_COUNT_W-1:0] sc_count;
  wire [   `JX_PHASE_W-1:0] sc_phase_next;
  wire                      sc_second_next;
  wire                      locked;
  wire                      evt_misaligned;
  wire                      evt_stretch;

  jx_slot_timer u_dut (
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
      .evt_stretch      (evt_stretch)
  );

  // --------------------------------------------------------------------------
  // Reset at the start, free afterwards
  // --------------------------------------------------------------------------
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (rst);

  // --------------------------------------------------------------------------
  // Cycles since the last sc_start, and idle cycles seen since then
  // --------------------------------------------------------------------------
  reg             seen_reg;
  reg [GAP_W-1:0] gap_reg;
  reg             idle_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      seen_reg      <= 1'b0;
      gap_reg       <= {GAP_W{1'b0}};
      idle_seen_reg <= 1'b0;
    end else if (sc_start) begin
      seen_reg      <= 1'b1;
      gap_reg       <= 5'd1;
      idle_seen_reg <= 1'b0;
    end else begin
      if (gap_reg != {GAP_W{1'b1}}) gap_reg <= gap_reg + 1'b1;
      if (sc_phase == PHASE_IDLE) idle_seen_reg <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Grid of the next cycle, as the units load it
  // --------------------------------------------------------------------------
  reg                   rst_past_reg;
  reg [`JX_PHASE_W-1:0] phase_next_past_reg;
  reg                   second_next_past_reg;

  always @(posedge clk) begin
    rst_past_reg         <= rst;
    phase_next_past_reg  <= sc_phase_next;
    second_next_past_reg <= sc_second_next;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(*) begin
    if (!init_reg && !rst && seen_reg) begin
      // never shorter than six cycles
      if (sc_start) assert (gap_reg >= SC_MIN);
      // exactly six cycles without a stretch
      if (!idle_seen_reg && sc_phase != PHASE_IDLE) assert (sc_start == (gap_reg == SC_MIN));
      // progress: the next start within 17 cycles
      assert (gap_reg <= SC_MAX);
      if (gap_reg == SC_MAX) assert (sc_start);
    end
    // a unit phase register loaded from the next grid matches the outputs
    if (!init_reg && !rst && !rst_past_reg) begin
      assert (sc_phase == phase_next_past_reg);
      assert (sc_second == second_next_past_reg);
      assert (sc_start == (phase_next_past_reg == 3'd0));
    end
  end

endmodule
