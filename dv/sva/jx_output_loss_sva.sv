// ============================================================================
// jx_output_loss_sva.sv : loss skip, drain and head-report checks
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_output_loss_sva #(
    parameter int P = `JX_NUM_PORTS
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       sc_start,
    input wire                       skip_hold,
    input wire [            2*P-1:0] fire_hot,
    input wire                       fire_any,
    input wire [            2*P-1:0] drain_cand,
    input wire [            2*P-1:0] settled,
    input wire [            2*P-1:0] lossy,
    input wire [            2*P-1:0] step,
    input wire [            2*P-1:0] step_in,
    input wire [            2*P-1:0] cover_reg,
    input wire [            2*P-1:0] done_reg,
    input wire [            2*P-1:0] done_set,
    input wire [            2*P-1:0] occ_inc,
    input wire [            2*P-1:0] occ_dec,
    input wire [            2*P-1:0] snap_zero,
    input wire [            2*P-1:0] other_ok,
    input wire [       `JX_PORT_W:0] bc_answer_pair,
    input wire                       answer_fresh,
    input wire                       age_tick,
    input wire                       search_valid,
    input wire [       `JX_PORT_W:0] search_pair,
    input wire                       search1_valid,
    input wire [       `JX_PORT_W:0] search1_pair,
    input wire [            2*P-1:0] ev_valid,
    input wire [    `JX_STAMP_W-1:0] ev_stamp [2*P],
    input wire [`JX_EPOCH_AGE_W-1:0] ev_age   [2*P],
    input wire [              P-1:0] newer    [2*P],
    input wire [              P-1:0] own_seen [2*P]
);

  localparam int PAIRS = 2 * P;
  localparam int PW = `JX_PORT_W;
  localparam logic [`JX_EPOCH_AGE_W-1:0] AGE_OLD = '1;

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

  // Every skip is a drained skip
  a_fire_drained_only :
  assert property (@(posedge clk) disable iff (rst) (fire_hot & ~drain_cand) == '0);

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

  // ==========================================================================
  // Write order
  // ==========================================================================
  a_tick_at_start :
  assert property (@(posedge clk) disable iff (rst) age_tick |-> sc_start);

  // The search result is the fresh answer of two cycles before
  a_search1_fresh :
  assert property (@(posedge clk) disable iff (rst)
      search1_valid |-> $past(answer_fresh) && search1_pair == $past(bc_answer_pair));

  a_search_fresh :
  assert property (@(posedge clk) disable iff (rst)
      search_valid |-> $past(search1_valid) && search_pair == $past(search1_pair));

  // A net declared inside a generate loop gets a single $past history in
  // the Verilator build, shared by all iterations, so the per-pair values
  // are gathered here in packed form.
  logic [PAIRS-1:0]                      load;
  logic [PAIRS-1:0]                      ask;
  logic [PAIRS-1:0][    `JX_STAMP_W-1:0] stamp;
  logic [PAIRS-1:0][`JX_EPOCH_AGE_W-1:0] age;
  logic [PAIRS-1:0][`JX_EPOCH_AGE_W-1:0] age_next;
  logic [PAIRS-1:0][              P-1:0] bits;
  logic [PAIRS-1:0][              P-1:0] own_only;

  always_comb begin
    for (int k = 0; k < PAIRS; k++) begin
      load[k]     = search_valid && search_pair == k[PW:0];
      ask[k]      = answer_fresh && bc_answer_pair == k[PW:0];
      stamp[k]    = ev_stamp[k];
      age[k]      = ev_age[k];
      age_next[k] = (ev_age[k] == AGE_OLD) ? AGE_OLD : ev_age[k] + 1'b1;
      bits[k]     = newer[k];
      own_only[k] = newer[k] & ~own_seen[k] & ~((k >= P) ? (snap_zero[PAIRS-1:P] | other_ok[PAIRS-1:P]) :
                                                            (snap_zero[P-1:0] | other_ok[P-1:0]));
    end
  end

  genvar gp;
  generate
    for (gp = 0; gp < PAIRS; gp = gp + 1) begin : g_pair
      // A step clears the evidence and the order bits of its pair
      a_ev_step_clear :
      assert property (@(posedge clk) disable iff (rst) step[gp] |=> !ev_valid[gp] && bits[gp] == '0);

      // Evidence and order bits appear only with an update from a fresh answer
      a_ev_set_fresh :
      assert property (@(posedge clk) disable iff (rst)
          ev_valid[gp] && !$past(ev_valid[gp]) |-> $past(load[gp]));

      a_newer_set_fresh :
      assert property (@(posedge clk) disable iff (rst)
          (bits[gp] & ~$past(bits[gp])) != '0 |-> $past(ask[gp]));

      // Between updates the stamp holds and the age steps with the tick,
      // saturating at the oldest value
      a_ev_stamp_hold :
      assert property (@(posedge clk) disable iff (rst)
          ev_valid[gp] && $past(ev_valid[gp]) && !$past(load[gp]) |-> stamp[gp] == $past(stamp[gp]));

      a_ev_age_step :
      assert property (@(posedge clk) disable iff (rst)
          ev_valid[gp] && $past(ev_valid[gp]) && !$past(load[gp]) |->
          age[gp] == ($past(age_tick) ? $past(age_next[gp]) : $past(age[gp])));

      a_ev_age_saturate :
      assert property (@(posedge clk) disable iff (rst)
          ev_valid[gp] && $past(ev_valid[gp]) && $past(age[gp]) == AGE_OLD && !$past(load[gp]) |->
          age[gp] == AGE_OLD);

      // Order bits are only set together with the evidence they were
      // compared against
      a_newer_has_ev :
      assert property (@(posedge clk) disable iff (rst) bits[gp] != '0 |-> ev_valid[gp]);

      // A drain that only the write order can finish
      c_order_drain :
      cover property (@(posedge clk) disable iff (rst)
          done_set[gp] && !done_reg[gp] && own_only[gp] != '0);
    end
  endgenerate

  c_age_tick :
  cover property (@(posedge clk) disable iff (rst) age_tick);

endmodule

bind jx_output_loss jx_output_loss_sva u_loss_sva (
    .clk           (clk),
    .rst           (rst),
    .sc_start      (sc_start),
    .skip_hold     (skip_hold),
    .fire_hot      (fire_hot),
    .fire_any      (fire_any),
    .drain_cand    (drain_cand),
    .settled       (settled),
    .lossy         (lossy),
    .step          (step),
    .step_in       (step_in),
    .cover_reg     (cover_reg),
    .done_reg      (done_reg),
    .done_set      (done_set),
    .occ_inc       (occ_inc),
    .occ_dec       (occ_dec),
    .snap_zero     (snap_zero),
    .other_ok      (other_ok),
    .bc_answer_pair(bc_answer_pair),
    .answer_fresh  (answer_fresh),
    .age_tick      (age_tick),
    .search_valid  (search2_valid_reg),
    .search_pair   (search2_pair_reg),
    .search1_valid (search1_valid_reg),
    .search1_pair  (search1_pair_reg),
    .ev_valid      (ev_valid_reg),
    .ev_stamp      (ev_stamp_reg),
    .ev_age        (ev_age_reg),
    .newer         (newer_reg),
    .own_seen      (own_seen_reg)
);
