// ============================================================================
// jx_ibm_own_sva.sv : input buffer cell ownership checks
// ============================================================================

`include "jx_defs.vh"

module jx_ibm_own_sva (
    input wire                                   clk,
    input wire                                   rst,
    input wire                                   free_take,
    input wire                                   enq_valid,
    input wire [                 `JX_CELL_W-1:0] enq_cell,
    input wire                                   rel_valid,
    input wire [                 `JX_CELL_W-1:0] rel_cell,
    input wire                                   evt_fatal,
    // Internal state
    input wire                                   push_a,
    input wire                                   push_b,
    input wire [                 `JX_CELL_W-1:0] push_a_cell,
    input wire [                 `JX_CELL_W-1:0] push_b_cell,
    input wire                                   pop,
    input wire [                 `JX_CELL_W-1:0] ring_cell,
    input wire                                   fetch_valid_reg,
    input wire                                   free_valid_reg,
    input wire [                 `JX_CELL_W-1:0] free_cell_reg,
    input wire                                   enq_valid_reg,
    input wire [                 `JX_CELL_W-1:0] enq_cell_reg,
    input wire [                `JX_QUEUE_W-1:0] enq_queue_reg,
    input wire                                   deq_step,
    input wire [                 `JX_CELL_W-1:0] alloc_cell_reg,
    input wire [                `JX_QUEUE_W-1:0] alloc_queue_reg,
    input wire                                   readout,
    input wire [                 `JX_CELL_W-1:0] copy_cell_reg,
    input wire [                   `JX_CELL_W:0] ring_count_reg,
    input wire [`JX_NUM_QUEUES*`JX_CELL_CNT_W-1:0] qcount_reg
);

  localparam int NQ = `JX_NUM_QUEUES;
  localparam int CW = `JX_CELL_W;
  localparam int CNT_W = `JX_CELL_CNT_W;
  localparam int CELLS = `JX_CELLS;

  typedef enum logic [2:0] {
    OWN_INIT,
    OWN_FREE,
    OWN_HELD,
    OWN_STAGED,
    OWN_QUEUED,
    OWN_COPY
  } owner_t;

  // ==========================================================================
  // Reference owner of every cell and order of every queue
  // ==========================================================================
  // An uncorrectable link or free-list entry loses cells by design, so the
  // checks stop at the first evt_fatal until the next reset.
  owner_t          owner       [CELLS];
  logic   [CW-1:0] queue_cells [   NQ] [$];
  logic            fatal_seen;
  int              free_cells;
  logic   [CW-1:0] oldest;
  logic            queued;

  always_comb begin
    free_cells = 0;
    for (int c = 0; c < CELLS; c++) if (owner[c] == OWN_FREE) free_cells++;
    queued = queue_cells[alloc_queue_reg].size() != 0;
    oldest = queued ? queue_cells[alloc_queue_reg][0] : '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < CELLS; c++) owner[c] <= OWN_INIT;
      for (int q = 0; q < NQ; q++) queue_cells[q].delete();
      fatal_seen <= 1'b0;
    end else begin
      if (evt_fatal) fatal_seen <= 1'b1;
      if (free_take) owner[free_cell_reg] <= OWN_HELD;
      if (enq_valid) owner[enq_cell] <= OWN_STAGED;
      if (enq_valid_reg) begin
        owner[enq_cell_reg] <= OWN_QUEUED;
        queue_cells[enq_queue_reg].push_back(enq_cell_reg);
      end
      if (deq_step && queued) begin
        owner[alloc_cell_reg] <= OWN_COPY;
        void'(queue_cells[alloc_queue_reg].pop_front());
      end
      if (push_a) owner[push_a_cell] <= OWN_FREE;
      if (push_b) owner[push_b_cell] <= OWN_FREE;
    end
  end

  // ==========================================================================
  // Each cell is free, held by the ingress, queued once or being copied
  // ==========================================================================
  a_push_not_free :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      push_a |-> owner[push_a_cell] != OWN_FREE);

  a_push_pair_not_free :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      push_b |-> owner[push_b_cell] != OWN_FREE && push_b_cell != push_a_cell);

  a_pop_free :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      pop |-> owner[ring_cell] == OWN_FREE);

  a_take_free :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      free_take |-> free_valid_reg && owner[free_cell_reg] == OWN_FREE);

  a_enq_held :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      enq_valid |-> owner[enq_cell] == OWN_HELD);

  a_rel_held :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      rel_valid |-> owner[rel_cell] == OWN_HELD && !(enq_valid && enq_cell == rel_cell));

  a_deq_oldest :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      deq_step |-> queued && alloc_cell_reg == oldest);

  a_readout_copied :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      readout |-> owner[copy_cell_reg] == OWN_COPY);

  a_free_cells :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      free_cells == int'(ring_count_reg) + int'(fetch_valid_reg) + int'(free_valid_reg));

  generate
    for (genvar gq = 0; gq < NQ; gq++) begin : g_queue
      a_queue_count :
      assert property (@(posedge clk) disable iff (rst || fatal_seen)
          int'(qcount_reg[gq*CNT_W+:CNT_W]) == queue_cells[gq].size());
    end
  endgenerate

endmodule

bind jx_ibm jx_ibm_own_sva u_own (
    .clk            (clk),
    .rst            (rst),
    .free_take      (free_take),
    .enq_valid      (enq_valid),
    .enq_cell       (enq_cell),
    .rel_valid      (rel_valid),
    .rel_cell       (rel_cell),
    .evt_fatal      (|evt_fatal_hit),
    .push_a         (push_a),
    .push_b         (push_b),
    .push_a_cell    (push_a_cell),
    .push_b_cell    (push_b_cell),
    .pop            (pop),
    .ring_cell      (ring_cell),
    .fetch_valid_reg(fetch_valid_reg),
    .free_valid_reg (free_valid_reg),
    .free_cell_reg  (free_cell_reg),
    .enq_valid_reg  (enq_valid_reg),
    .enq_cell_reg   (enq_cell_reg),
    .enq_queue_reg  (enq_queue_reg),
    .deq_step       (deq_step),
    .alloc_cell_reg (alloc_cell_reg),
    .alloc_queue_reg(alloc_queue_reg),
    .readout        (readout),
    .copy_cell_reg  (copy_cell_reg),
    .ring_count_reg (ring_count_reg),
    .qcount_reg     (qcount_reg)
);
