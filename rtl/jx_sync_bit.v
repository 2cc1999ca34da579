// ============================================================================
// jx_sync_bit.v : multi-flop synchronizer for one level signal
// ============================================================================

module jx_sync_bit #(
    parameter integer STAGES    = 2,
    parameter         RESET_VAL = 1'b0
) (
    input  wire clk,
    input  wire rst,
    input  wire async_in,
    output wire sync_out
);

  reg [STAGES-1:0] chain_reg;

  always @(posedge clk) begin
    if (rst) chain_reg <= {STAGES{RESET_VAL}};
    else chain_reg <= {chain_reg[STAGES-2:0], async_in};
  end

  assign sync_out = chain_reg[STAGES-1];

endmodule
