// ============================================================================
// jx_cong_sva.sv : congestion counter checks
// ============================================================================

`include "jx_defs.vh"

module jx_cong_sva #(
    parameter integer P     = `JX_NUM_PORTS,
    parameter integer NQ    = `JX_NUM_QUEUES,
    parameter integer CNT_W = `JX_CONG_CNT_W,
    parameter integer INC_W = $clog2(`JX_NUM_PORTS + 1)
) (
    input wire                clk,
    input wire                rst,
    input wire                sc_start,
    // Mirrored ports that no check reads
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         2:0] cfg_shift,
    input wire [       P-1:0] adm_class,
    input wire [     P*P-1:0] adm_fanout,
    input wire [       P-1:0] dlv_class,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [       P-1:0] adm_valid,
    input wire [       P-1:0] dlv_valid,
    input wire [      NQ-1:0] order_hold,
    input wire [      NQ-1:0] cong_mask,
    input wire [NQ*CNT_W-1:0] count_reg,
    input wire [NQ*INC_W-1:0] inc_reg,
    input wire [NQ*INC_W-1:0] ret_reg,
    input wire [       P-1:0] ret_valid,
    input wire [      NQ-1:0] dec_apply_reg
);

  // ==========================================================================
  // Counters
  // ==========================================================================
  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_queue
      wire [CNT_W-1:0] count = count_reg[gq*CNT_W+:CNT_W];
      wire [INC_W-1:0] inc = inc_reg[gq*INC_W+:INC_W];

      wire [INC_W-1:0] ret = ret_reg[gq*INC_W+:INC_W];

      a_no_underflow :
      assert property (@(posedge clk) disable iff (rst)
          {1'b0, count} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc} >=
          {{(CNT_W + 1 - INC_W) {1'b0}}, ret} + {{CNT_W{1'b0}}, dec_apply_reg[gq]});

      a_no_overflow :
      assert property (@(posedge clk) disable iff (rst)
          {1'b0, count} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc} <= {1'b0, {CNT_W{1'b1}}});
    end
  endgenerate

  // ==========================================================================
  // Mask timing
  // ==========================================================================
  a_mask_changes_after_start :
  assert property (@(posedge clk) disable iff (rst) !$past(
      sc_start
  ) && !$past(
      rst
  ) |-> $stable(
      cong_mask
  ));

  // An order hold seen two cycles after sc_start prunes its output and class
  // from the next sc_start until the one after
  logic [NQ-1:0] hold_seen;
  logic [NQ-1:0] hold_due;
  logic          start_d1;
  logic          start_d2;

  always_ff @(posedge clk) begin
    if (rst) begin
      start_d1  <= 1'b0;
      start_d2  <= 1'b0;
      hold_seen <= '0;
      hold_due  <= '0;
    end else begin
      start_d1 <= sc_start;
      start_d2 <= start_d1;
      if (start_d2) hold_seen <= order_hold;
      if (sc_start) hold_due <= hold_seen;
    end
  end

  a_hold_prunes :
  assert property (@(posedge clk) disable iff (rst) (cong_mask & hold_due) == hold_due);

  // Inputs are known
  a_adm_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(adm_valid));

  a_ret_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(ret_valid));

  a_dlv_known :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> !$isunknown(dlv_valid));

  a_hold_known :
  assert property (@(posedge clk) disable iff (rst) start_d2 |-> !$isunknown(order_hold));

endmodule

bind jx_cong jx_cong_sva u_sva (
    .clk          (clk),
    .rst          (rst),
    .sc_start     (sc_start),
    .cfg_shift    (cfg_shift),
    .adm_valid    (adm_valid),
    .adm_class    (adm_class),
    .adm_fanout   (adm_fanout),
    .dlv_valid    (dlv_valid),
    .dlv_class    (dlv_class),
    .order_hold   (order_hold),
    .cong_mask    (cong_mask),
    .count_reg    (count_reg),
    .inc_reg      (inc_reg),
    .ret_reg      (ret_reg),
    .ret_valid    (ret_valid),
    .dec_apply_reg(dec_apply_reg)
);
