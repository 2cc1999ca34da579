// ============================================================================
// jx_reseq_fair_sva.sv : release engine wait bound
// ============================================================================

`include "jx_defs.vh"

module jx_reseq_fair_sva (
    input wire                       clk,
    input wire                       rst,
    input wire                       issue,
    input wire [       `JX_PORT_W:0] pend_idx,
    input wire [2*`JX_NUM_PORTS-1:0] pend_reg
);

  localparam int P = `JX_NUM_PORTS;
  localparam int PAIRS = 2 * P;
  localparam int COUNT_W = 16;

  // Wait of a pending pair
  localparam int ISSUE_BOUND = PAIRS - 1;
  localparam int CYCLE_BOUND = (12 * (6 * P + 132)) / 5 + 1;

  logic [COUNT_W-1:0] wait_issues[PAIRS];
  logic [COUNT_W-1:0] wait_cycles[PAIRS];
  logic [  PAIRS-1:0] issue_over;
  logic [  PAIRS-1:0] cycle_over;

  always_ff @(posedge clk) begin
    for (int q = 0; q < PAIRS; q++) begin
      if (rst || !pend_reg[q] || (issue && int'(pend_idx) == q)) begin
        wait_issues[q] <= '0;
        wait_cycles[q] <= '0;
      end else begin
        if (issue && wait_issues[q] != '1) wait_issues[q] <= wait_issues[q] + 1'b1;
        if (wait_cycles[q] != '1) wait_cycles[q] <= wait_cycles[q] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < PAIRS; q++) begin
      issue_over[q] = int'(wait_issues[q]) > ISSUE_BOUND;
      cycle_over[q] = int'(wait_cycles[q]) > CYCLE_BOUND;
    end
  end

  // ==========================================================================
  // Every pending pair is issued within the bound
  // ==========================================================================
  a_issue_bound :
  assert property (@(posedge clk) disable iff (rst) issue_over == '0);

  a_cycle_bound :
  assert property (@(posedge clk) disable iff (rst) cycle_over == '0);

  c_waited :
  cover property (@(posedge clk) disable iff (rst) issue && wait_issues[int'(pend_idx)] >= 2);

endmodule

bind jx_output jx_reseq_fair_sva u_fair (
    .clk     (clk),
    .rst     (rst),
    .issue   (issue),
    .pend_idx(pend_idx),
    .pend_reg(pend_reg)
);
