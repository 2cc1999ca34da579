// ============================================================================
// jx_output_loss_sva.sv : loss skip, drain and head-report checks
// ============================================================================

`include "jx_defs.vh"

module jx_output_loss_sva (
    input wire                          clk,
    input wire                          rst,
    input wire                          skip_hold,
    input wire [2*`JX_NUM_PORTS-1:0]    fire_hot,
    input wire                          fire_any,
    input wire [2*`JX_NUM_PORTS-1:0]    drain_cand,
    input wire [2*`JX_NUM_PORTS-1:0]    quiet_cand,
    input wire [2*`JX_NUM_PORTS-1:0]    settled,
    input wire [2*`JX_NUM_PORTS-1:0]    lossy,
    input wire [2*`JX_NUM_PORTS-1:0]    step_in,
    input wire [2*`JX_NUM_PORTS-1:0]    cover_reg,
    input wire [2*`JX_NUM_PORTS-1:0]    done_reg,
    input wire [2*`JX_NUM_PORTS-1:0]    multi_pair,
    input wire [2*`JX_NUM_PORTS-1:0]    occ_inc,
    input wire [2*`JX_NUM_PORTS-1:0]    occ_dec
);

  // ==========================================================================
  // Skips
  // ==========================================================================
  a_fire_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(fire_hot) && fire_any == (fire_hot != '0));

  // No skip while an arrival is sorted or filed
  a_fire_not_filing :
  assert property (@(posedge clk) disable iff (rst) skip_hold |-> !fire_any);

  // A skip needs a recorded loss and a pair that the release engine has left
  a_fire_settled :
  assert property (@(posedge clk) disable iff (rst) (fire_hot & ~(settled & lossy)) == '0);

  // A skip is drained, or the class is quiet with more than one recorded loss
  a_fire_drained_or_quiet :
  assert property (@(posedge clk) disable iff (rst)
      (fire_hot & ~(drain_cand | (quiet_cand & multi_pair))) == '0);

  a_fire_drained :
  assert property (@(posedge clk) disable iff (rst) (drain_cand & ~done_reg) == '0);

  // A skip and another step never meet on one pair
  a_fire_alone :
  assert property (@(posedge clk) disable iff (rst) (fire_hot & step_in) == '0);

  // ==========================================================================
  // Drains
  // ==========================================================================
  // Only pairs with a recorded loss are covered, and a drained pair is not
  a_cover_lossy :
  assert property (@(posedge clk) disable iff (rst) (cover_reg & ~lossy) == '0);

  a_cover_undrained :
  assert property (@(posedge clk) disable iff (rst) (cover_reg & done_reg) == '0);

  // Writes are taken in phase 1 and filings in phase 5
  a_occ_one_way :
  assert property (@(posedge clk) disable iff (rst) (occ_inc & occ_dec) == '0);

  c_drain_skip :
  cover property (@(posedge clk) disable iff (rst) (fire_hot & drain_cand) != '0);

  c_quiet_skip :
  cover property (@(posedge clk) disable iff (rst) (fire_hot & ~drain_cand) != '0);

endmodule

bind jx_output_loss jx_output_loss_sva u_loss_sva (
    .clk        (clk),
    .rst        (rst),
    .skip_hold  (skip_hold),
    .fire_hot   (fire_hot),
    .fire_any   (fire_any),
    .drain_cand (drain_cand),
    .quiet_cand (quiet_cand),
    .settled    (settled),
    .lossy      (lossy),
    .step_in    (step_in),
    .cover_reg  (cover_reg),
    .done_reg   (done_reg),
    .multi_pair ({{`JX_NUM_PORTS{multi[1]}}, {`JX_NUM_PORTS{multi[0]}}}),
    .occ_inc    (occ_inc),
    .occ_dec    (occ_dec)
);
