// ============================================================================
// jx_sp_ram_sva.sv : single-port RAM wrapper checks
// ============================================================================

module jx_sp_ram_sva #(
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input wire              clk,
    input wire              ce,
    input wire              we,
    input wire [ADDR_W-1:0] addr
);

  a_known_controls :
  assert property (@(posedge clk) !$isunknown(ce));

  a_known_write_enable :
  assert property (@(posedge clk) ce |-> !$isunknown(we));

  a_known_address :
  assert property (@(posedge clk) ce |-> !$isunknown(addr));

  // The macro tiling maps an address past DEPTH onto a real word
  a_address_in_range :
  assert property (@(posedge clk) ce |-> int'(addr) < DEPTH);

endmodule

bind jx_sp_ram jx_sp_ram_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_sp_ram_sva (
    .clk (clk),
    .ce  (ce),
    .we  (we),
    .addr(addr)
);
