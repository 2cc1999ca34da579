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
    output wire                   sc_start
);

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

  always @(*) begin
    if (first_reg) begin
      if (START_IN_RESET != 0) assume (rst);
      else assume (!rst && phase_reg == 3'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Phase walk with optional idle stretch
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) phase_reg <= 3'd0;
    else if (phase_reg == PHASE_LAST || phase_reg == PHASE_IDLE)
      phase_reg <= stretch ? PHASE_IDLE : 3'd0;
    else phase_reg <= phase_reg + 1'b1;
  end

  assign first    = first_reg;
  assign phase    = phase_reg;
  assign sc_start = !rst && (phase_reg == 3'd0);

endmodule
