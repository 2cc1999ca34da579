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
    input wire [              P-1:0] mb_cp_valid,
    input wire [              P-1:0] mb_cp_class,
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
    input wire [    `JX_STAMP_W-1:0] order_count_reg[2],
    input wire [                1:0] order_tick_reg,
    input wire [                1:0] age_tick_reg,
    input wire [  2*`JX_STAMP_W-1:0] order_count,
    input wire [                1:0] order_tick,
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
  localparam int STW = `JX_STAMP_W;
  localparam int EPOCH_W = `JX_EPOCH_W;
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
  // A class SC is an SC in which a middle buffer takes a copy of the class
  // for this output. The class count steps by one in phase 1 of it, the cycle
  // after the start, and the tick follows in phase 2 when the new count
  // starts an epoch. Every unit applies the tick in phase 3.
  logic                start_q;
  logic [1:0]          class_sc;
  logic [1:0]          class_step;
  logic [1:0][STW-1:0] count;
  logic [1:0]          epoch_first;

  always_ff @(posedge clk) begin
    start_q <= sc_start;
    if (sc_start) begin
      class_sc[0] <= |(mb_cp_valid & ~mb_cp_class);
      class_sc[1] <= |(mb_cp_valid & mb_cp_class);
    end
  end

  always_comb begin
    class_step = class_sc & {2{start_q}};
    for (int c = 0; c < 2; c++) begin
      count[c]       = order_count_reg[c];
      epoch_first[c] = count[c][EPOCH_W-1:0] == '0;
    end
  end

  a_order_reset :
  assert property (@(posedge clk) $past(rst) && !rst |->
      count == '0 && order_tick_reg == '0 && age_tick_reg == '0);

  a_order_ports :
  assert property (@(posedge clk) disable iff (rst) order_count == count && order_tick == order_tick_reg);

  a_order_count_step :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |->
      count[0] == $past(count[0]) + STW'($past(class_step[0])) &&
      count[1] == $past(count[1]) + STW'($past(class_step[1])));

  a_order_tick :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |->
      order_tick_reg == ($past(class_step) & epoch_first));

  a_age_tick_delay :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> age_tick_reg == $past(order_tick_reg));

  a_age_tick_phase :
  assert property (@(posedge clk) disable iff (rst) age_tick_reg != '0 |-> $past(sc_start, 3));

  c_order_tick_class0 :
  cover property (@(posedge clk) disable iff (rst) order_tick_reg[0]);

  c_order_tick_class1 :
  cover property (@(posedge clk) disable iff (rst) order_tick_reg[1]);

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

      // Between updates the stamp holds and the age steps with the tick of
      // the pair's class, saturating at the oldest value
      a_ev_stamp_hold :
      assert property (@(posedge clk) disable iff (rst)
          ev_valid[gp] && $past(ev_valid[gp]) && !$past(load[gp]) |-> stamp[gp] == $past(stamp[gp]));

      a_ev_age_step :
      assert property (@(posedge clk) disable iff (rst)
          ev_valid[gp] && $past(ev_valid[gp]) && !$past(load[gp]) |->
          age[gp] == ($past(age_tick_reg[gp/P]) ? $past(age_next[gp]) : $past(age[gp])));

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

endmodule

bind jx_output_loss jx_output_loss_sva u_loss_sva (
    .clk           (clk),
    .rst           (rst),
    .sc_start      (sc_start),
    .mb_cp_valid   (mb_cp_valid),
    .mb_cp_class   (mb_cp_class),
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
    .order_count_reg(order_count_reg),
    .order_tick_reg(order_tick_reg),
    .age_tick_reg  (age_tick_reg),
    .order_count   (order_count),
    .order_tick    (order_tick),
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
