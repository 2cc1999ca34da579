// ============================================================================
// jx_top_reset_sva.sv : unit reset stage and handshake gate checks
// ============================================================================

`include "jx_defs.vh"

module jx_top_reset_sva #(
    parameter integer P     = `JX_NUM_PORTS,
    parameter integer UNITS = 1
) (
    input wire             clk,
    input wire             rst,
    input wire [UNITS-1:0] unit_rst_reg,
    input wire [    P-1:0] s_axis_tready,
    input wire [    P-1:0] m_axis_tvalid
);

  // ==========================================================================
  // Unit resets
  // ==========================================================================
  a_units_in_step :
  assert property (@(posedge clk) unit_rst_reg == {UNITS{unit_rst_reg[0]}});

  // One cycle behind the synchronizer, so the units are still in reset in the
  // cycle in which the handshake gates open
  a_units_follow_sync :
  assert property (@(posedge clk) unit_rst_reg[0] == $past(rst));

  // ==========================================================================
  // Handshake gates
  // ==========================================================================
  a_ready_low_in_reset :
  assert property (@(posedge clk) rst || unit_rst_reg[0] |-> s_axis_tready == {P{1'b0}});

  a_valid_low_in_reset :
  assert property (@(posedge clk) rst || unit_rst_reg[0] |-> m_axis_tvalid == {P{1'b0}});

endmodule

bind jx_top jx_top_reset_sva #(
    .UNITS(UNIT_RESETS)
) u_reset_sva (
    .clk          (clk),
    .rst          (rst),
    .unit_rst_reg (unit_rst_reg),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid)
);
