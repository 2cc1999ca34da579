// ============================================================================
// jx_sc_grid.v : phase register of a unit
// ============================================================================

`include "jx_defs.vh"

module jx_sc_grid (
    input wire clk,
    input wire rst,

    // Grid of the next cycle
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Grid of the unit
    output wire [`JX_PHASE_W-1:0] sc_phase,
    output wire                   sc_start,
    output wire                   sc_second,
    output wire                   slot_start
);

  localparam integer PHASE_W = `JX_PHASE_W;
  localparam [PHASE_W-1:0] PHASE_FIRST = {PHASE_W{1'b0}};

  reg  [PHASE_W-1:0] phase_reg;
  reg                start_reg;
  reg                second_reg;
  reg                slot_start_reg;

  wire               start_next = (sc_phase_next == PHASE_FIRST);

  // Leaves reset at the start of SC 0, as the slot timer does
  always @(posedge clk) begin
    if (rst) begin
      phase_reg      <= PHASE_FIRST;
      start_reg      <= 1'b1;
      second_reg     <= 1'b0;
      slot_start_reg <= 1'b1;
    end else begin
      phase_reg      <= sc_phase_next;
      start_reg      <= start_next;
      second_reg     <= sc_second_next;
      slot_start_reg <= start_next & ~sc_second_next;
    end
  end

  assign sc_phase   = phase_reg;
  assign sc_start   = start_reg;
  assign sc_second  = second_reg;
  assign slot_start = slot_start_reg;

endmodule
