// ============================================================================
// jx_grid_sva.sv : unit phase registers against the slot timer
// ============================================================================

`include "jx_defs.vh"

module jx_grid_sva #(
    parameter integer P = `JX_NUM_PORTS
) (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase,
    input wire                   sc_start,
    input wire                   sc_second,
    input wire                   slot_start
);

  // One grid word per unit register, compared with the slot timer outputs
  wire [5:0] timer_grid = {sc_phase, sc_start, sc_second, slot_start};

`define JX_UNIT_GRID(unit) {unit.u_grid.sc_phase, unit.u_grid.sc_start, unit.u_grid.sc_second, unit.u_grid.slot_start}

  // ==========================================================================
  // Single units
  // ==========================================================================
  a_copy_sel_grid :
  assert property (@(posedge clk) disable iff (rst)
      `JX_UNIT_GRID(u_copy_sel) == timer_grid);

  a_alloc_grid :
  assert property (@(posedge clk) disable iff (rst)
      `JX_UNIT_GRID(u_alloc) == timer_grid);

  a_matcher_grid :
  assert property (@(posedge clk) disable iff (rst)
      `JX_UNIT_GRID(u_matcher) == timer_grid);

  a_group_table_grid :
  assert property (@(posedge clk) disable iff (rst)
      `JX_UNIT_GRID(u_group_table) == timer_grid);

  a_cong_grid :
  assert property (@(posedge clk) disable iff (rst)
      `JX_UNIT_GRID(u_cong) == timer_grid);

  // ==========================================================================
  // Per-port units
  // ==========================================================================
  genvar gk;
  generate
    for (gk = 0; gk < P; gk = gk + 1) begin : g_unit
      a_ibm_grid :
      assert property (@(posedge clk) disable iff (rst)
          `JX_UNIT_GRID(g_port[gk].u_ibm) == timer_grid);

      a_mid_buf_grid :
      assert property (@(posedge clk) disable iff (rst)
          `JX_UNIT_GRID(g_mid[gk].u_mid_buf) == timer_grid);

      a_output_grid :
      assert property (@(posedge clk) disable iff (rst)
          `JX_UNIT_GRID(g_out[gk].u_output) == timer_grid);

      a_egress_grid :
      assert property (@(posedge clk) disable iff (rst)
          `JX_UNIT_GRID(g_out[gk].u_egress) == timer_grid);
    end
  endgenerate

`undef JX_UNIT_GRID

endmodule

bind jx_top jx_grid_sva u_grid_sva (
    .clk       (clk),
    .rst       (rst),
    .sc_phase  (sc_phase),
    .sc_start  (sc_start),
    .sc_second (sc_second),
    .slot_start(slot_start)
);
