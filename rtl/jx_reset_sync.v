// ============================================================================
// jx_reset_sync.v : reset synchronizer for one clock domain
// ============================================================================

module jx_reset_sync #(
    parameter integer STAGES = 3
) (
    input  wire clk,
    input  wire rst_n_async,
    output wire rst_sync
);

  // Assertion is asynchronous so that a domain whose clock is stopped still
  // enters reset. Release is synchronous. This is the only asynchronous reset
  // in the design.
  reg [STAGES-1:0] chain_reg;

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) chain_reg <= {STAGES{1'b1}};
    else chain_reg <= {chain_reg[STAGES-2:0], 1'b0};
  end

  assign rst_sync = chain_reg[STAGES-1];

endmodule
