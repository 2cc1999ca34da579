// ============================================================================
// jx_mid_buf_own_sva.sv : middle buffer cell ownership checks
// ============================================================================

`include "jx_defs.vh"

module jx_mid_buf_own_sva (
    input wire                      clk,
    input wire                      rst,
    input wire                      sc_start,
    input wire [   `JX_PHASE_W-1:0] sc_phase,
    input wire                      cp_valid,
    input wire [    `JX_PORT_W-1:0] cp_output,
    input wire                      cp_class,
    input wire                      gnt_valid,
    input wire [    `JX_PORT_W-1:0] gnt_output,
    input wire                      gnt_class,
    input wire                      evt_fatal,
    // Internal state
    input wire [    `JX_CELL_W-1:0] alloc_cell_reg,
    input wire [    `JX_CELL_W-1:0] gnt_head,
    input wire                      unlink,
    input wire [    `JX_CELL_W-1:0] rd_cell_reg,
    input wire [   `JX_QUEUE_W-1:0] rd_voq_reg,
    input wire [`JX_CELL_CNT_W-1:0] free_count_reg,
    input wire [`JX_CELL_CNT_W-1:0] fresh_reg,
    input wire [`JX_CELL_CNT_W-1:0] occupancy_reg
);

  localparam int NQ = `JX_NUM_QUEUES;
  localparam int QW = `JX_QUEUE_W;
  localparam int CW = `JX_CELL_W;
  localparam int CNT_W = `JX_CELL_CNT_W;
  localparam int CELLS = `JX_CELLS;

  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_ALLOC,
    OWN_QUEUED
  } owner_t;

  wire [QW-1:0] cp_voq = {cp_class, cp_output};
  wire [QW-1:0] gnt_voq = {gnt_class, gnt_output};
  wire alloc_seen = (sc_phase == 3'd2) && cp_valid;
  wire link_in = (sc_phase == 3'd5) && cp_valid;
  wire read_start = sc_start && gnt_valid;

  // ==========================================================================
  // Reference owner of every cell and order of every VOQ
  // ==========================================================================
  // An uncorrectable link or free-list entry loses cells by design, so the
  // checks stop at the first evt_fatal until the next reset.
  owner_t         owner      [CELLS];
  logic   [CW-1:0] voq_cells [NQ][$];
  logic            fatal_seen;
  int              free_cells;
  int              busy_cells;
  logic   [CW-1:0] oldest_gnt;
  logic   [CW-1:0] oldest_rd;
  logic            gnt_queued;

  always_comb begin
    free_cells = 0;
    busy_cells = 0;
    for (int c = 0; c < CELLS; c++) begin
      if (owner[c] == OWN_FREE) free_cells++;
      else busy_cells++;
    end
    gnt_queued = voq_cells[gnt_voq].size() != 0;
    oldest_gnt = gnt_queued ? voq_cells[gnt_voq][0] : '0;
    oldest_rd  = (voq_cells[rd_voq_reg].size() != 0) ? voq_cells[rd_voq_reg][0] : '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < CELLS; c++) owner[c] <= OWN_FREE;
      for (int v = 0; v < NQ; v++) voq_cells[v].delete();
      fatal_seen <= 1'b0;
    end else begin
      if (evt_fatal) fatal_seen <= 1'b1;
      if (alloc_seen) owner[alloc_cell_reg] <= OWN_ALLOC;
      if (link_in) begin
        owner[alloc_cell_reg] <= OWN_QUEUED;
        voq_cells[cp_voq].push_back(alloc_cell_reg);
      end
      if (unlink && voq_cells[rd_voq_reg].size() != 0) begin
        owner[rd_cell_reg] <= OWN_FREE;
        void'(voq_cells[rd_voq_reg].pop_front());
      end
    end
  end

  // ==========================================================================
  // Each cell is free, queued in one VOQ or being read
  // ==========================================================================
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      alloc_seen |-> owner[alloc_cell_reg] == OWN_FREE);

  a_link_allocated :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      link_in |-> owner[alloc_cell_reg] == OWN_ALLOC);

  a_read_oldest :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      read_start |-> gnt_queued && gnt_head == oldest_gnt);

  a_unlink_oldest :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      unlink |-> owner[rd_cell_reg] == OWN_QUEUED && rd_cell_reg == oldest_rd);

  // Counts at the SC boundary, when no copy is between allocation and link
  a_free_cells :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      sc_start |-> free_cells == int'(free_count_reg) + CELLS - int'(fresh_reg));

  a_busy_cells :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      sc_start |-> busy_cells == int'(occupancy_reg));

endmodule

bind jx_mid_buf jx_mid_buf_own_sva u_own (
    .clk           (clk),
    .rst           (rst),
    .sc_start      (sc_start),
    .sc_phase      (sc_phase),
    .cp_valid      (cp_valid),
    .cp_output     (cp_output),
    .cp_class      (cp_class),
    .gnt_valid     (gnt_valid),
    .gnt_output    (gnt_output),
    .gnt_class     (gnt_class),
    .evt_fatal     (evt_fatal),
    .alloc_cell_reg(alloc_cell_reg),
    .gnt_head      (gnt_head),
    .unlink        (unlink),
    .rd_cell_reg   (rd_cell_reg),
    .rd_voq_reg    (rd_voq_reg),
    .free_count_reg(free_count_reg),
    .fresh_reg     (fresh_reg),
    .occupancy_reg (occupancy_reg)
);
