// ============================================================================
// jx_group_table_sva.sv : group table lookup and bank access checks
// ============================================================================

`include "jx_defs.vh"

module jx_group_table_sva #(
    parameter integer P  = `JX_NUM_PORTS,
    parameter integer GW = `JX_GROUP_W
) (
    input wire            clk,
    input wire            rst,
    input wire            sc_start,
    input wire            slot_start,
    input wire [   P-1:0] lk_valid,
    input wire [   P-1:0] lk_ready,
    input wire [P*GW-1:0] lk_group,
    input wire [   P-1:0] rsp_valid,
    input wire            sw_req,
    input wire            sw_write,
    input wire            sw_ack,
    input wire            sw_err,
    input wire            sw_commit,
    input wire            commit_busy,
    input wire            init_busy,
    input wire            active_bank,
    input wire [     3:0] src_init,
    input wire [     3:0] src_lookup,
    input wire [     3:0] src_sw_read,
    input wire [     3:0] src_sw_write,
    input wire [     3:0] src_copy_read,
    input wire [     3:0] src_copy_write,
    input wire [     2:0] new_corr,
    input wire [     2:0] new_uncorr,
    input wire [`JX_GT_CORR_CHECKS-1:0] evt_corr_hit,
    input wire [`JX_GT_UNCORR_CHECKS-1:0] evt_uncorr_hit
);

  // ==========================================================================
  // Lookup handshake
  // ==========================================================================
  logic [P-1:0] used;

  always_ff @(posedge clk) begin
    if (rst) used <= '0;
    else used <= slot_start ? (lk_valid & lk_ready) : (used | (lk_valid & lk_ready));
  end

  genvar gp;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_port
      a_ready_needs_valid :
      assert property (@(posedge clk) disable iff (rst) lk_ready[gp] |-> lk_valid[gp]);

      a_one_per_slot :
      assert property (@(posedge clk) disable iff (rst) lk_ready[gp] && !slot_start |-> !used[gp]);

      a_request_stable :
      assert property (@(posedge clk) disable iff (rst)
          lk_valid[gp] && !lk_ready[gp] ##1 !rst |-> lk_valid[gp]
          && $stable(
          lk_group[gp*GW+:GW]
      ));

      a_response_follows :
      assert property (@(posedge clk) disable iff (rst)
          lk_valid[gp] && lk_ready[gp] |-> ##2 rsp_valid[gp]);

      a_response_has_request :
      assert property (@(posedge clk) disable iff (rst) rsp_valid[gp] |-> $past(
          lk_valid[gp] && lk_ready[gp], 2
      ));
    end
  endgenerate

  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (rst) init_busy |-> lk_ready == '0);

  // ==========================================================================
  // Bank access
  // ==========================================================================
  genvar gk;
  generate
    for (gk = 0; gk < 4; gk = gk + 1) begin : g_ram
      a_one_access :
      assert property (@(posedge clk) disable iff (rst) $onehot0(
          {
            src_init[gk],
            src_lookup[gk],
            src_sw_read[gk],
            src_sw_write[gk],
            src_copy_read[gk],
            src_copy_write[gk]
          }
      ));

      a_lookup_active_only :
      assert property (@(posedge clk) disable iff (rst) src_lookup[gk] |-> 1'(gk / 2) == active_bank);

      a_write_shadow_only :
      assert property (@(posedge clk) disable iff (rst)
          src_sw_write[gk] || src_copy_write[gk] |-> 1'(gk / 2) != active_bank);
    end
  endgenerate

  a_no_write_while_busy :
  assert property (@(posedge clk) disable iff (rst)
      (src_sw_write != '0) |-> !commit_busy && !init_busy);

  // ==========================================================================
  // Software handshake
  // ==========================================================================
  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (rst) sw_ack ##1 !rst |-> !sw_ack);

  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (rst) sw_ack |-> sw_req);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (rst) sw_err |-> sw_ack);

  a_err_only_writes :
  assert property (@(posedge clk) disable iff (rst) sw_err |-> sw_write);

  a_refused_when_busy :
  assert property (@(posedge clk) disable iff (rst)
      sw_req && sw_write && (commit_busy || init_busy) |-> src_sw_write == '0);

  // A commit taken since the last SC start swaps the banks on the edge that
  // begins the next SC, so every access of that phase 0 uses the new bank
  logic commit_taken;
  logic active_prev;

  always_ff @(posedge clk) begin
    active_prev <= active_bank;
    if (rst) commit_taken <= 1'b0;
    else if (sw_commit && !commit_busy && !init_busy) commit_taken <= 1'b1;
    else if (sc_start) commit_taken <= 1'b0;
  end

  a_bank_swap_at_start :
  assert property (@(posedge clk) disable iff (rst)
      active_bank != active_prev |-> sc_start && commit_busy);

  a_bank_swap_after_commit :
  assert property (@(posedge clk) disable iff (rst)
      sc_start |-> (active_bank != active_prev) == commit_taken);

  a_commit_sets_busy :
  assert property (@(posedge clk) disable iff (rst)
      sw_commit && !commit_busy && !init_busy ##1 !rst |-> commit_busy);

  // ==========================================================================
  // ECC event flags
  // ==========================================================================
  a_evt_corr_flags :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> $countones(
      evt_corr_hit
  ) == $past(
      $countones(new_corr)
  ));

  a_evt_uncorr_flags :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> $countones(
      evt_uncorr_hit
  ) == $past(
      $countones(new_uncorr)
  ));

endmodule

bind jx_group_table jx_group_table_sva u_sva (
    .clk           (clk),
    .rst           (rst),
    .sc_start      (sc_start),
    .slot_start    (slot_start),
    .lk_valid      (lk_valid),
    .lk_ready      (lk_ready),
    .lk_group      (lk_group),
    .rsp_valid     (rsp_valid),
    .sw_req        (sw_req),
    .sw_write      (sw_write),
    .sw_ack        (sw_ack),
    .sw_err        (sw_err),
    .sw_commit     (sw_commit),
    .commit_busy   (commit_busy),
    .init_busy     (init_busy),
    .active_bank   (active_bank),
    .src_init      (src_init),
    .src_lookup    (src_lookup),
    .src_sw_read   (src_sw_read),
    .src_sw_write  (src_sw_write),
    .src_copy_read (src_copy_read),
    .src_copy_write(src_copy_write),
    .new_corr      (new_corr),
    .new_uncorr    (new_uncorr),
    .evt_corr_hit  (evt_corr_hit),
    .evt_uncorr_hit(evt_uncorr_hit)
);
