// ============================================================================
// jx_copy_sel_fv.sv : formal wrapper of the copy selector
// ============================================================================

`include "jx_defs.vh"

module jx_copy_sel_fv (
    input wire                                    clk,
    input wire                                    rst,
    input wire                                    stretch,
    input wire                                    cfg_age_enable,
    input wire [                            11:0] cfg_hold_limit,
    input wire [               `JX_NUM_PORTS-1:0] enq_valid,
    input wire [   `JX_NUM_PORTS*`JX_QUEUE_W-1:0] enq_queue,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] queue_aged,
    input wire [               `JX_NUM_PORTS-1:0] mb_release,
    input wire [               `JX_NUM_PORTS-1:0] alloc_unused
);

  localparam integer NP = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer FW = `JX_FCN_W;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer CNT_W = `JX_CELL_CNT_W;

  // --------------------------------------------------------------------------
  // Reset at the start and the SC phase walk
  // --------------------------------------------------------------------------
  wire                   first;
  wire [`JX_PHASE_W-1:0] phase;
  wire                   sc_start;
  wire [`JX_PHASE_W-1:0] phase_next;
  wire                   second_next;

  jx_fv_phase #(
      .START_IN_RESET(1)
  ) u_phase (
      .clk        (clk),
      .rst        (rst),
      .stretch    (stretch),
      .first      (first),
      .phase      (phase),
      .sc_start   (sc_start),
      .phase_next (phase_next),
      .second_next(second_next)
  );

  // Configuration held
  reg [11:0] hold_limit_reg;
  always @(posedge clk) hold_limit_reg <= cfg_hold_limit;
  always @(*) if (!first) assume (cfg_hold_limit == hold_limit_reg);

  wire [   NP-1:0] dec_valid;
  wire [NP*QW-1:0] dec_queue;
  wire [NP*FW-1:0] dec_offset;
  wire [   PW-1:0] dec_ptr;
  wire [   NP-1:0] dec_avail;
  wire [   FW-1:0] dec_total;
  wire             evt_hold;

  jx_copy_sel u_dut (
      .clk           (clk),
      .rst           (rst),
      .sc_phase_next (phase_next),
      .sc_second_next(second_next),
      .cfg_age_enable(cfg_age_enable),
      .cfg_hold_limit(cfg_hold_limit),
      .enq_valid     (enq_valid),
      .enq_queue     (enq_queue),
      .queue_aged    (queue_aged),
      .mb_release    (mb_release),
      .alloc_unused  (alloc_unused),
      .dec_valid     (dec_valid),
      .dec_queue     (dec_queue),
      .dec_offset    (dec_offset),
      .dec_ptr       (dec_ptr),
      .dec_avail     (dec_avail),
      .dec_total     (dec_total),
      .evt_hold      (evt_hold)
  );

  // --------------------------------------------------------------------------
  // Reference queue counts as a decision must see them
  // --------------------------------------------------------------------------
  // Enqueues of SC n-1 and the dequeues of D(n-1) count in D(n).
  reg [CNT_W-1:0] cnt_reg      [0:NP*NQ-1];
  reg [CNT_W-1:0] acc_reg      [0:NP*NQ-1];
  reg [CNT_W-1:0] seen_reg     [0:NP*NQ-1];
  reg [CNT_W-1:0] cnt_view     [0:NP*NQ-1];
  reg [CNT_W-1:0] enq_one      [0:NP*NQ-1];
  reg             dec_seen_reg;

  always @(*) begin : ref_view
    integer i, q;
    for (i = 0; i < NP; i = i + 1) begin
      for (q = 0; q < NQ; q = q + 1) begin
        cnt_view[i*NQ+q] = cnt_reg[i*NQ+q] + acc_reg[i*NQ+q]
            - ((dec_valid[i] && dec_queue[i*QW+:QW] == q[QW-1:0]) ? 1'b1 : 1'b0);
        enq_one[i*NQ+q] = (enq_valid[i] && enq_queue[i*QW+:QW] == q[QW-1:0]) ? 1'b1 : 1'b0;
      end
    end
  end

  // The input buffer never reports more cells than a queue can hold
  always @(*) begin : env_enq
    integer i, q;
    for (i = 0; i < NP; i = i + 1) begin
      for (q = 0; q < NQ; q = q + 1) begin
        if (enq_one[i*NQ+q] != 0) assume (cnt_reg[i*NQ+q] + acc_reg[i*NQ+q] < 8'd120);
      end
    end
  end

  always @(posedge clk) begin : ref_state
    integer j;
    if (rst) begin
      for (j = 0; j < NP * NQ; j = j + 1) begin
        cnt_reg[j]  <= {CNT_W{1'b0}};
        acc_reg[j]  <= {CNT_W{1'b0}};
        seen_reg[j] <= {CNT_W{1'b0}};
      end
      dec_seen_reg <= 1'b0;
    end else if (sc_start) begin
      for (j = 0; j < NP * NQ; j = j + 1) begin
        cnt_reg[j]  <= cnt_view[j];
        acc_reg[j]  <= enq_one[j];
        seen_reg[j] <= cnt_view[j];
      end
      dec_seen_reg <= 1'b1;
    end else begin
      for (j = 0; j < NP * NQ; j = j + 1) acc_reg[j] <= acc_reg[j] + enq_one[j];
    end
  end

  // --------------------------------------------------------------------------
  // Properties, checked where a decision lands
  // --------------------------------------------------------------------------
  wire landed = !first && !rst && sc_start && dec_seen_reg;
  wire [FW:0] fcn_of[0:NP-1];
  wire [FW:0] end_of[0:NP-1];
  reg [FW:0] fcn_sum;
  reg [FW:0] avail_count;

  always @(*) begin : sums
    integer i;
    fcn_sum = {(FW + 1) {1'b0}};
    avail_count = {(FW + 1) {1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      if (dec_valid[i]) fcn_sum = fcn_sum + fcn_of[i];
      if (dec_avail[i]) avail_count = avail_count + 1'b1;
    end
  end

  // selected FCNs sum to the reserved count, at most C
  always @(*) if (landed) assert (fcn_sum == dec_total);
  always @(*) if (landed) assert (dec_total <= avail_count);

  genvar gi, gj;
  generate
    for (gi = 0; gi < NP; gi = gi + 1) begin : g_in
      assign fcn_of[gi] = dec_queue[gi*QW+:PW] + 1'b1;
      assign end_of[gi] = dec_offset[gi*FW+:FW] + fcn_of[gi];

      // a selected queue holds a cell
      always @(*)
        if (landed && dec_valid[gi])
          assert (seen_reg[gi*NQ+dec_queue[gi*QW+:QW]] != {CNT_W{1'b0}});

      // its reserved buffers lie inside the total, apart from every other cell
      always @(*) if (landed && dec_valid[gi]) assert (end_of[gi] <= dec_total);
      for (gj = gi + 1; gj < NP; gj = gj + 1) begin : g_other
        always @(*)
          if (landed && dec_valid[gi] && dec_valid[gj])
            assert (end_of[gi] <= dec_offset[gj*FW+:FW] || end_of[gj] <= dec_offset[gi*FW+:FW]);
      end
    end
  endgenerate

endmodule
