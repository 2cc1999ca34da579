// ============================================================================
// jx_tp_ram_sva.sv : two-port RAM wrapper checks
// ============================================================================

module jx_tp_ram_sva #(
    parameter integer ADDR_W = 7
) (
    input wire              clk,
    input wire              re,
    input wire [ADDR_W-1:0] raddr,
    input wire              we,
    input wire [ADDR_W-1:0] waddr
);

  // The read data of such a cycle is undefined, so no user may issue it
  a_no_read_during_write :
  assert property (@(posedge clk) !(re && we && (raddr == waddr)));

  a_known_controls :
  assert property (@(posedge clk) !$isunknown({re, we}));

  a_known_read_address :
  assert property (@(posedge clk) re |-> !$isunknown(raddr));

  a_known_write_address :
  assert property (@(posedge clk) we |-> !$isunknown(waddr));

endmodule

bind jx_tp_ram jx_tp_ram_sva #(
    .ADDR_W(ADDR_W)
) u_tp_ram_sva (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr)
);
