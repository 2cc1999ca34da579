// ============================================================================
// jx_cong.v : admitted-copy counts and dynamic congestion threshold
// ============================================================================

`include "jx_defs.vh"

module jx_cong (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Configuration, threshold factor 2^(cfg_shift - 3)
    input wire [2:0] cfg_shift,

    // Admissions, one per ingress port
    input wire [              `JX_NUM_PORTS-1:0] adm_valid,
    input wire [              `JX_NUM_PORTS-1:0] adm_class,
    input wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0] adm_fanout,

    // Returns of cells lost with their input-buffer descriptor
    input wire [              `JX_NUM_PORTS-1:0] ret_valid,
    input wire [              `JX_NUM_PORTS-1:0] ret_class,
    input wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0] ret_fanout,

    // Deliveries into the output buffers, one per output
    input wire [`JX_NUM_PORTS-1:0] dlv_valid,
    input wire [`JX_NUM_PORTS-1:0] dlv_class,

    // Old middle-buffer heads, bit class * NUM_PORTS + output
    input wire [`JX_NUM_QUEUES-1:0] order_hold,

    // Congested (output, class), bit class * NUM_PORTS + output
    output wire [`JX_NUM_QUEUES-1:0] cong_mask
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer CNT_W = `JX_CONG_CNT_W;
  localparam integer INC_W = $clog2(P + 1);
  localparam integer GROUP = 8;
  localparam integer NGROUPS = (NQ + GROUP - 1) / GROUP;
  localparam integer PART_W = CNT_W + 3;
  localparam integer TOTAL_W = CNT_W + $clog2(NQ) + 1;
  // Threshold budget and per-queue cap. The budget keeps the copies held for
  // outputs stalled downstream below 96 per middle buffer on average, and the
  // cap keeps stalled pairs from taking the budget of the draining ones.
  localparam integer BUDGET = `JX_CONG_BUDGET * P;
  localparam integer CAP = `JX_CONG_CAP;
  localparam integer THR_W = CNT_W;
  localparam [2:0] SHIFT_UNITY = 3'd3;
  localparam [2:0] SHIFT_MAX = 3'd5;

  // --------------------------------------------------------------------------
  // Phase register
  // --------------------------------------------------------------------------
  wire [`JX_PHASE_W-1:0] sc_phase_unused;
  wire                   sc_start;
  wire                   sc_second_unused;
  wire                   slot_start_unused;

  jx_sc_grid u_grid (
      .clk           (clk),
      .rst           (rst),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .sc_phase      (sc_phase_unused),
      .sc_start      (sc_start),
      .sc_second     (sc_second_unused),
      .slot_start    (slot_start_unused)
  );

  // ==========================================================================
  // Admission and delivery inputs
  // ==========================================================================
  reg [  P-1:0] adm_valid_reg;
  reg [  P-1:0] adm_class_reg;
  reg [P*P-1:0] adm_fanout_reg;
  reg [  P-1:0] ret_valid_reg;
  reg [  P-1:0] ret_class_reg;
  reg [P*P-1:0] ret_fanout_reg;
  reg [ NQ-1:0] dec_reg;


  always @(posedge clk) begin : deliveries
    integer o;
    integer c;
    if (rst) begin
      adm_valid_reg <= {P{1'b0}};
      ret_valid_reg <= {P{1'b0}};
      dec_reg       <= {NQ{1'b0}};
    end else begin
      adm_valid_reg <= adm_valid;
      ret_valid_reg <= ret_valid;
      for (o = 0; o < P; o = o + 1) begin
        for (c = 0; c < 2; c = c + 1) begin
          dec_reg[c*P+o] <= sc_start && dlv_valid[o] && (dlv_class[o] == c[0]);
        end
      end
    end
  end

  always @(posedge clk) begin
    adm_class_reg  <= adm_class;
    adm_fanout_reg <= adm_fanout;
    ret_class_reg  <= ret_class;
    ret_fanout_reg <= ret_fanout;
  end

  // --------------------------------------------------------------------------
  // Increments per (output, class)
  // --------------------------------------------------------------------------
  // Each increment is the jx_popcount of the inputs whose copy of that class
  // goes to that output in this cycle
  wire [NQ*INC_W-1:0] inc_next;
  wire [NQ*INC_W-1:0] ret_next;
  reg  [NQ*INC_W-1:0] inc_reg;
  reg  [NQ*INC_W-1:0] ret_reg;
  reg  [      NQ-1:0] dec_apply_reg;

  genvar gc, go, gi;
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_class
      for (go = 0; go < P; go = go + 1) begin : g_out
        wire [P-1:0] hit;
        wire [P-1:0] ret_hit;
        for (gi = 0; gi < P; gi = gi + 1) begin : g_in
          assign hit[gi] = adm_valid_reg[gi] && (adm_class_reg[gi] == (gc != 0)) &&
              adm_fanout_reg[gi*P+go];
          assign ret_hit[gi] = ret_valid_reg[gi] && (ret_class_reg[gi] == (gc != 0)) &&
              ret_fanout_reg[gi*P+go];
        end
        jx_popcount #(
            .WIDTH  (P),
            .COUNT_W(INC_W)
        ) u_inc (
            .bits (hit),
            .count(inc_next[(gc*P+go)*INC_W+:INC_W])
        );
        jx_popcount #(
            .WIDTH  (P),
            .COUNT_W(INC_W)
        ) u_ret (
            .bits (ret_hit),
            .count(ret_next[(gc*P+go)*INC_W+:INC_W])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      inc_reg       <= {(NQ * INC_W) {1'b0}};
      ret_reg       <= {(NQ * INC_W) {1'b0}};
      dec_apply_reg <= {NQ{1'b0}};
    end else begin
      inc_reg       <= inc_next;
      ret_reg       <= ret_next;
      dec_apply_reg <= dec_reg;
    end
  end

  // ==========================================================================
  // Admitted-copy counters
  // ==========================================================================
  reg [NQ*CNT_W-1:0] count_reg;

  always @(posedge clk) begin : counters
    integer i;
    if (rst) begin
      count_reg <= {(NQ * CNT_W) {1'b0}};
    end else begin
      for (i = 0; i < NQ; i = i + 1) begin
        count_reg[i*CNT_W+:CNT_W] <= count_reg[i*CNT_W+:CNT_W]
            + {{(CNT_W - INC_W) {1'b0}}, inc_reg[i*INC_W+:INC_W]}
            - {{(CNT_W - INC_W) {1'b0}}, ret_reg[i*INC_W+:INC_W]}
            - {{(CNT_W - 1) {1'b0}}, dec_apply_reg[i]};
      end
    end
  end

  // ==========================================================================
  // Threshold pipeline
  // ==========================================================================
  // The snapshot is taken two cycles after sc_start of SC k, so it holds every
  // admission of SC k-1 and every delivery held in SC k-1. The mask computed
  // from it is loaded at the next sc_start. The order hold is sampled in the
  // same cycle and prunes its output and class regardless of the counts, so
  // that no copy stays queued long enough to lose its write order.
  reg                      start_d1_reg;
  reg                      start_d2_reg;
  reg [      NQ*CNT_W-1:0] snap_reg;
  reg [NGROUPS*PART_W-1:0] part_next;
  reg [NGROUPS*PART_W-1:0] part_reg;
  reg [       TOTAL_W-1:0] total_next;
  reg [       TOTAL_W-1:0] total_reg;
  reg [       TOTAL_W-1:0] free_reg;
  reg [         THR_W-1:0] thresh_next;
  reg [         THR_W-1:0] thresh_reg;
  reg [            NQ-1:0] hold_reg;
  reg [            NQ-1:0] mask_next;
  reg [            NQ-1:0] mask_reg;
  reg [               2:0] shift;
  reg [     TOTAL_W+2-1:0] scaled;

  always @(posedge clk) begin
    if (rst) begin
      start_d1_reg <= 1'b0;
      start_d2_reg <= 1'b0;
    end else begin
      start_d1_reg <= sc_start;
      start_d2_reg <= start_d1_reg;
    end
  end

  // Group sums
  always @* begin : group_sums
    integer i;
    part_next = {(NGROUPS * PART_W) {1'b0}};
    for (i = 0; i < NQ; i = i + 1) begin
      part_next[(i/GROUP)*PART_W+:PART_W] = part_next[(i/GROUP)*PART_W+:PART_W]
          + {3'b000, count_reg[i*CNT_W+:CNT_W]};
    end
  end

  // Total
  always @* begin : total
    integer i;
    total_next = {TOTAL_W{1'b0}};
    for (i = 0; i < NGROUPS; i = i + 1) begin
      total_next = total_next + {{(TOTAL_W - PART_W) {1'b0}}, part_reg[i*PART_W+:PART_W]};
    end
  end

  // Scaled free cells, capped
  always @* begin
    shift = (cfg_shift > SHIFT_MAX) ? SHIFT_MAX : cfg_shift;
    if (shift >= SHIFT_UNITY) begin
      scaled = {2'b00, free_reg} << (shift - SHIFT_UNITY);
    end else begin
      scaled = {2'b00, free_reg} >> (SHIFT_UNITY - shift);
    end
    if (scaled >= CAP[TOTAL_W+1:0]) thresh_next = CAP[THR_W-1:0];
    else thresh_next = scaled[THR_W-1:0];
  end

  always @* begin : compare
    integer i;
    for (i = 0; i < NQ; i = i + 1) begin
      mask_next[i] = (snap_reg[i*CNT_W+:CNT_W] >= thresh_reg) || hold_reg[i];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      snap_reg   <= {(NQ * CNT_W) {1'b0}};
      hold_reg   <= {NQ{1'b0}};
      part_reg   <= {(NGROUPS * PART_W) {1'b0}};
      total_reg  <= {TOTAL_W{1'b0}};
      free_reg   <= BUDGET[TOTAL_W-1:0];
      thresh_reg <= CAP[THR_W-1:0];
    end else begin
      if (start_d2_reg) begin
        snap_reg <= count_reg;
        hold_reg <= order_hold;
        part_reg <= part_next;
      end
      total_reg <= total_next;
      free_reg   <= (total_reg >= BUDGET[TOTAL_W-1:0]) ? {TOTAL_W{1'b0}} : BUDGET[TOTAL_W-1:0] - total_reg;
      thresh_reg <= thresh_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {NQ{1'b0}};
    end else if (sc_start) begin
      mask_reg <= mask_next;
    end
  end

  assign cong_mask = mask_reg;

endmodule
