// ============================================================================
// jx_output_list_sva.sv : output buffer class queue and free list checks
// ============================================================================

`include "jx_defs.vh"

module jx_output_list_sva (
    input wire                      clk,
    input wire                      rst,
    input wire                      alloc,
    input wire                      alloc_ready,
    input wire [    `JX_CELL_W-1:0] alloc_slot,
    input wire                      free_valid,
    input wire [    `JX_CELL_W-1:0] free_slot,
    input wire                      app_valid,
    input wire                      app_class,
    input wire [    `JX_CELL_W-1:0] app_slot,
    input wire                      pop_valid,
    input wire                      pop_class,
    input wire [    `JX_CELL_W-1:0] pop_slot,
    input wire                      link_load,
    input wire                      ring_read,
    input wire                      link_check,
    input wire                      free_check,
    input wire                      ecc_corr,
    input wire                      ecc_uncorr,
    input wire [`JX_CELL_CNT_W-1:0] count_high,
    input wire [`JX_CELL_CNT_W-1:0] count_low
);

  localparam int CELLS = `JX_CELLS;
  localparam int CW = `JX_CELL_W;
  localparam int NW = `JX_CELL_CNT_W;

  // ==========================================================================
  // Reference lists
  // ==========================================================================
  // An uncorrectable entry is fatal and leaves the lists untrusted until the
  // next reset, so the checks stop there
  logic broken_reg;
  logic [CELLS-1:0] in_use_reg;
  logic [NW:0] handed_reg;
  logic [CW-1:0] ring_reg[CELLS];
  logic [NW:0] ring_wr_reg;
  logic [NW:0] ring_rd_reg;
  logic [CW-1:0] queue_reg[2][CELLS];
  logic [NW:0] queue_wr_reg[2];
  logic [NW:0] queue_rd_reg[2];

  wire broken = broken_reg || ecc_uncorr;
  wire counting = handed_reg < CELLS;
  wire [NW:0] ring_count = ring_wr_reg - ring_rd_reg;
  wire [CW-1:0] ring_head = ring_reg[ring_rd_reg[CW-1:0]];
  wire [CW-1:0] queue_head = queue_reg[pop_class][queue_rd_reg[pop_class][CW-1:0]];
  wire handed_out = alloc && alloc_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      broken_reg   <= 1'b0;
      in_use_reg   <= '0;
      handed_reg   <= '0;
      ring_wr_reg  <= '0;
      ring_rd_reg  <= '0;
      queue_wr_reg <= '{'0, '0};
      queue_rd_reg <= '{'0, '0};
    end else begin
      if (ecc_uncorr) broken_reg <= 1'b1;

      // Slots held by a cell
      if (handed_out) in_use_reg[alloc_slot] <= 1'b1;
      if (free_valid) in_use_reg[free_slot] <= 1'b0;

      // Counter, then the ring in order of return
      if (handed_out && counting) handed_reg <= handed_reg + 1'b1;
      if (handed_out && !counting) ring_rd_reg <= ring_rd_reg + 1'b1;
      if (free_valid) begin
        ring_reg[ring_wr_reg[CW-1:0]] <= free_slot;
        ring_wr_reg <= ring_wr_reg + 1'b1;
      end

      // Class queues in order of append
      if (app_valid) begin
        queue_reg[app_class][queue_wr_reg[app_class][CW-1:0]] <= app_slot;
        queue_wr_reg[app_class] <= queue_wr_reg[app_class] + 1'b1;
      end
      if (pop_valid) queue_rd_reg[pop_class] <= queue_rd_reg[pop_class] + 1'b1;
    end
  end

  // ==========================================================================
  // Free list
  // ==========================================================================
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst || broken) handed_out |-> !in_use_reg[alloc_slot]);

  a_free_held :
  assert property (@(posedge clk) disable iff (rst || broken) free_valid |-> in_use_reg[free_slot]);

  a_counter_first :
  assert property (@(posedge clk) disable iff (rst || broken)
      handed_out && counting |-> alloc_slot == handed_reg[CW-1:0]);

  a_ring_order :
  assert property (@(posedge clk) disable iff (rst || broken)
      handed_out && !counting |-> ring_count != '0 && alloc_slot == ring_head);

  a_ring_fits :
  assert property (@(posedge clk) disable iff (rst || broken) ring_count <= CELLS);

  a_ring_after_counter :
  assert property (@(posedge clk) disable iff (rst) ring_read |-> !counting);

  // ==========================================================================
  // Class queues
  // ==========================================================================
  a_pop_order :
  assert property (@(posedge clk) disable iff (rst || broken) pop_valid |-> pop_slot == queue_head);

  a_count_high :
  assert property (@(posedge clk) disable iff (rst || broken)
      count_high == NW'(queue_wr_reg[0] - queue_rd_reg[0]));

  a_count_low :
  assert property (@(posedge clk) disable iff (rst || broken)
      count_low == NW'(queue_wr_reg[1] - queue_rd_reg[1]));

  // The head is loaded from the link array before the next pop
  a_pops_apart :
  assert property (@(posedge clk) disable iff (rst) link_load |-> !pop_valid);

  // ==========================================================================
  // Entry checks
  // ==========================================================================
  a_checks_apart :
  assert property (@(posedge clk) disable iff (rst) !(link_check && free_check));

  a_error_checked :
  assert property (@(posedge clk) disable iff (rst) ecc_corr || ecc_uncorr |-> link_check || free_check);

  c_ring_alloc :
  cover property (@(posedge clk) disable iff (rst) handed_out && !counting);

  c_link_read :
  cover property (@(posedge clk) disable iff (rst) link_check);

  c_list_corr :
  cover property (@(posedge clk) disable iff (rst) ecc_corr);

endmodule

bind jx_output_list jx_output_list_sva u_list_sva (
    .clk        (clk),
    .rst        (rst),
    .alloc      (alloc),
    .alloc_ready(alloc_ready),
    .alloc_slot (alloc_slot),
    .free_valid (free_valid),
    .free_slot  (free_slot),
    .app_valid  (app_valid),
    .app_class  (app_class),
    .app_slot   (app_slot),
    .pop_valid  (pop_valid),
    .pop_class  (eg_req_class),
    .pop_slot   (pop_slot),
    .link_load  (link_load_reg),
    .ring_read  (ring_take),
    .link_check (link_check_valid),
    .free_check (free_check_valid),
    .ecc_corr   (ecc_corr),
    .ecc_uncorr (ecc_uncorr),
    .count_high (count_reg[0]),
    .count_low  (count_reg[1])
);
