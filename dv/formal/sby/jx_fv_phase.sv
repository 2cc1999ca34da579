// ============================================================================
// jx_fv_phase.sv : formal start state and SC phase walk
// ============================================================================

`include "jx_defs.vh"

module jx_fv_phase #(
    parameter integer START_IN_RESET = 1
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   stretch,
    output wire                   first,
    output wire [`JX_PHASE_W-1:0] phase,
    output wire                   sc_start,
    output wire [`JX_PHASE_W-1:0] phase_next,
    output wire                   second_next
);

  localparam [`JX_PHASE_W-1:0] PHASE_FIRST = 3'd0;
  localparam [`JX_PHASE_W-1:0] PHASE_SECOND = 3'd1;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST = 3'd5;
  localparam [`JX_PHASE_W-1:0] PHASE_IDLE = `JX_PHASE_IDLE;

  // --------------------------------------------------------------------------
  // First cycle
  // --------------------------------------------------------------------------
  // A run either starts in reset, or out of reset at the first phase of an SC
  // with the state that the wrapper assumes.
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;

  reg [`JX_PHASE_W-1:0] phase_reg;
  reg [`JX_PHASE_W-1:0] phase_next_reg;
  reg                   second_next_reg;

  always @(*) begin
    if (first_reg) begin
      if (START_IN_RESET != 0) assume (rst);
      else
        assume (!rst && phase_reg == PHASE_FIRST && phase_next_reg == PHASE_SECOND &&
                !second_next_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Phase walk with optional idle stretch
  // --------------------------------------------------------------------------
  // The walk is the grid of the next cycle, as the slot timer drives it to
  // the unit phase registers. The visible phase follows one cycle later.
  always @(posedge clk) begin
    if (rst) begin
      phase_next_reg  <= PHASE_SECOND;
      second_next_reg <= 1'b0;
      phase_reg       <= PHASE_FIRST;
    end else begin
      phase_reg <= phase_next_reg;
      if (phase_next_reg == PHASE_LAST || phase_next_reg == PHASE_IDLE) begin
        phase_next_reg <= stretch ? PHASE_IDLE : PHASE_FIRST;
        if (!stretch) second_next_reg <= ~second_next_reg;
      end else begin
        phase_next_reg <= phase_next_reg + 1'b1;
      end
    end
  end

  assign first       = first_reg;
  assign phase       = phase_reg;
  assign sc_start    = !rst && (phase_reg == PHASE_FIRST);
  assign phase_next  = phase_next_reg;
  assign second_next = second_next_reg;

endmodule
