// ============================================================================
// jx_inj_sva.sv : one-shot ECC injection arm checks
// ============================================================================

`include "jx_defs.vh"

module jx_inj_sva #(
    parameter integer ARRAYS = 1
) (
    input wire                         clk,
    input wire                         rst,
    input wire [           ARRAYS-1:0] inj_arm,
    input wire [           ARRAYS-1:0] inj_write,
    input wire [           ARRAYS-1:0] inj_armed,
    input wire [`JX_INJ_PATTERN_W-1:0] inj_pattern
);

  genvar ga;
  generate
    for (ga = 0; ga < ARRAYS; ga = ga + 1) begin : g_array
      // An arm is kept until the next write of its array
      a_arm_taken :
      assert property (@(posedge clk) disable iff (rst) inj_arm[ga] |=> inj_armed[ga]);

      a_arm_held :
      assert property (@(posedge clk) disable iff (rst)
          inj_armed[ga] && !inj_write[ga] |=> inj_armed[ga]);

      // One write uses it up
      a_arm_one_shot :
      assert property (@(posedge clk) disable iff (rst)
          inj_armed[ga] && inj_write[ga] && !inj_arm[ga] |=> !inj_armed[ga]);

      a_arm_cause :
      assert property (@(posedge clk) disable iff (rst)
          !inj_armed[ga] && !inj_arm[ga] |=> !inj_armed[ga]);

      c_arm_fire :
      cover property (@(posedge clk) disable iff (rst) inj_armed[ga] && inj_write[ga]);
    end
  endgenerate

  a_pattern_set :
  assert property (@(posedge clk) disable iff (rst) (|inj_armed) |-> inj_pattern != '0);

endmodule

bind jx_ibm jx_inj_sva #(
    .ARRAYS(`JX_INJ_IB_ARRAYS)
) u_inj_sva (
    .clk        (clk),
    .rst        (rst),
    .inj_arm    (inj_arm),
    .inj_write  (inj_write),
    .inj_armed  (inj_armed_reg),
    .inj_pattern(inj_pattern)
);

bind jx_mid_buf jx_inj_sva #(
    .ARRAYS(`JX_INJ_MB_ARRAYS)
) u_inj_sva (
    .clk        (clk),
    .rst        (rst),
    .inj_arm    (inj_arm),
    .inj_write  (inj_write),
    .inj_armed  (inj_armed_reg),
    .inj_pattern(inj_pattern)
);

bind jx_output jx_inj_sva #(
    .ARRAYS(`JX_INJ_OB_ARRAYS)
) u_inj_sva (
    .clk        (clk),
    .rst        (rst),
    .inj_arm    (inj_arm),
    .inj_write  (inj_write),
    .inj_armed  (inj_armed_reg),
    .inj_pattern(inj_pattern)
);
