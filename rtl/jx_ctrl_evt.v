// ============================================================================
// jx_ctrl_evt.v : event counters, ECC log and interrupt causes
// ============================================================================

`include "jx_defs.vh"
`include "jx_reg_defs.vh"

module jx_ctrl_evt (
    input wire clk,
    input wire rst,

    // Ingress events
    input wire [           `JX_NUM_PORTS-1:0] ing_evt_valid,
    input wire [           `JX_NUM_PORTS-1:0] ing_evt_class,
    input wire [           `JX_NUM_PORTS-1:0] ing_evt_drop,
    input wire [`JX_NUM_PORTS*`JX_DROP_W-1:0] ing_evt_reason,

    // Egress and output events
    input wire [`JX_NUM_PORTS-1:0] eg_evt_valid,
    input wire [`JX_NUM_PORTS-1:0] eg_evt_class,
    input wire [`JX_NUM_PORTS-1:0] out_evt_kill,
    input wire [`JX_NUM_PORTS-1:0] out_evt_loss,
    input wire [`JX_NUM_PORTS-1:0] out_evt_late,

    // ECC events
    input wire [                `JX_GT_CORR_CHECKS-1:0] gt_corr_hit,
    input wire [              `JX_GT_UNCORR_CHECKS-1:0] gt_uncorr_hit,
    input wire [  `JX_NUM_PORTS*`JX_IB_CORR_CHECKS-1:0] ib_corr_hit,
    input wire [`JX_NUM_PORTS*`JX_IB_UNCORR_CHECKS-1:0] ib_uncorr_hit,
    input wire [ `JX_NUM_PORTS*`JX_IB_FATAL_CHECKS-1:0] ib_fatal_hit,
    input wire [  `JX_NUM_PORTS*`JX_MB_CORR_CHECKS-1:0] mb_corr_hit,
    input wire [`JX_NUM_PORTS*`JX_MB_UNCORR_CHECKS-1:0] mb_uncorr_hit,
    input wire [                     `JX_NUM_PORTS-1:0] mb_fatal,
    input wire [                     `JX_NUM_PORTS-1:0] ob_ecc_corr,
    input wire [                     `JX_NUM_PORTS-1:0] ob_ecc_uncorr,
    input wire [                     `JX_NUM_PORTS-1:0] ob_fatal,
    input wire [                     `JX_NUM_PORTS-1:0] ob_list_broken,

    // Timing and scheduler events
    input wire slot_evt_misaligned,
    input wire slot_evt_stretch,
    input wire sel_evt_hold,

    // Counter values and log
    output wire [`JX_NUM_PORTS*`JX_PORT_CNTS*`JX_CNT_W-1:0] cnt_port,
    output wire [            `JX_GLOBAL_CNTS*`JX_CNT_W-1:0] cnt_global,
    output wire [                                     31:0] ecc_log,
    output wire [                                      9:0] int_cause
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer CNT_W = `JX_CNT_W;
  localparam integer PORT_CNTS = `JX_PORT_CNTS;
  localparam integer GLOBAL_CNTS = `JX_GLOBAL_CNTS;
  localparam integer DROP_W = `JX_DROP_W;
  localparam integer SOURCES = 1 + 3 * P;
  localparam integer IB_CORR = `JX_IB_CORR_CHECKS;
  localparam integer IB_UNCORR = `JX_IB_UNCORR_CHECKS;
  localparam integer IB_FATAL = `JX_IB_FATAL_CHECKS;
  localparam integer MB_CORR = `JX_MB_CORR_CHECKS;
  localparam integer MB_UNCORR = `JX_MB_UNCORR_CHECKS;
  localparam integer GT_CORR = `JX_GT_CORR_CHECKS;
  localparam integer GT_UNCORR = `JX_GT_UNCORR_CHECKS;
  // Flags summed per counter
  localparam integer CORR_FLAGS = GT_CORR + P * (IB_CORR + MB_CORR + 1);
  localparam integer BAD_FLAGS = GT_UNCORR + P * (IB_UNCORR + IB_FATAL + MB_UNCORR + 3);
  localparam integer CORR_SUM_W = $clog2(CORR_FLAGS + 1);
  localparam integer BAD_SUM_W = $clog2(BAD_FLAGS + 1);
  localparam integer CAUSES = 10;
  localparam integer SRC_W = 8;
  localparam integer LOG_W = 32;
  localparam integer LOG_FLAGS = 3;
  localparam integer LOG_FILL_W = LOG_W - SRC_W - LOG_FLAGS;

  // Global counter index
  localparam integer CNT_MISALIGN = 0;
  localparam integer CNT_STRETCH = 1;
  localparam integer CNT_HOLD = 2;
  localparam integer CNT_ECC_CORR = 3;
  localparam integer CNT_ECC_UNCORR = 4;

  // Interrupt cause bits
  localparam integer INT_ECC_CORR = 0;
  localparam integer INT_ECC_UNCORR = 1;
  localparam integer INT_FATAL = 2;
  localparam integer INT_KILL = 3;
  localparam integer INT_LOSS = 4;
  localparam integer INT_LATE = 5;
  localparam integer INT_MISALIGN = 6;
  localparam integer INT_STRETCH = 7;
  localparam integer INT_HOLD = 8;
  localparam integer INT_DROP = 9;

  // ECC source id bases
  localparam [7:0] SRC_GT = 8'h00;
  localparam [7:0] SRC_IB = 8'h10;
  localparam [7:0] SRC_MB = 8'h20;
  localparam [7:0] SRC_OB = 8'h30;

  // Source id of event bit k
  function automatic [7:0] source_id;
    input integer k;
    begin
      if (k == 0) source_id = SRC_GT;
      else if (k <= P) source_id = SRC_IB + k[7:0] - 8'd1;
      else if (k <= 2 * P) source_id = SRC_MB + k[7:0] - 8'd1 - P[7:0];
      else source_id = SRC_OB + k[7:0] - 8'd1 - 8'd2 * P[7:0];
    end
  endfunction

  // ==========================================================================
  // Input stage
  // ==========================================================================
  reg [          P-1:0] ing_valid_reg;
  reg [          P-1:0] ing_class_reg;
  reg [          P-1:0] ing_drop_reg;
  reg [   P*DROP_W-1:0] ing_reason_reg;
  reg [          P-1:0] eg_valid_reg;
  reg [          P-1:0] eg_class_reg;
  reg [          P-1:0] kill_reg;
  reg [          P-1:0] skip_reg;
  reg [          P-1:0] late_reg;
  reg [    GT_CORR-1:0] gt_corr_reg;
  reg [  GT_UNCORR-1:0] gt_uncorr_reg;
  reg [  P*IB_CORR-1:0] ib_corr_reg;
  reg [P*IB_UNCORR-1:0] ib_uncorr_reg;
  reg [ P*IB_FATAL-1:0] ib_fatal_reg;
  reg [  P*MB_CORR-1:0] mb_corr_reg;
  reg [P*MB_UNCORR-1:0] mb_uncorr_reg;
  reg [          P-1:0] mb_fatal_reg;
  reg [          P-1:0] ob_corr_reg;
  reg [          P-1:0] ob_uncorr_reg;
  reg [          P-1:0] ob_fatal_reg;
  reg [          P-1:0] ob_broken_reg;
  reg                   misalign_reg;
  reg                   stretch_reg;
  reg                   hold_reg;

  // Source order is the id order, so the lowest index is the lowest id
  always @(posedge clk) begin
    if (rst) begin
      ing_valid_reg  <= {P{1'b0}};
      ing_class_reg  <= {P{1'b0}};
      ing_drop_reg   <= {P{1'b0}};
      ing_reason_reg <= {(P * DROP_W) {1'b0}};
      eg_valid_reg   <= {P{1'b0}};
      eg_class_reg   <= {P{1'b0}};
      kill_reg       <= {P{1'b0}};
      skip_reg       <= {P{1'b0}};
      late_reg       <= {P{1'b0}};
      gt_corr_reg    <= {GT_CORR{1'b0}};
      gt_uncorr_reg  <= {GT_UNCORR{1'b0}};
      ib_corr_reg    <= {(P * IB_CORR) {1'b0}};
      ib_uncorr_reg  <= {(P * IB_UNCORR) {1'b0}};
      ib_fatal_reg   <= {(P * IB_FATAL) {1'b0}};
      mb_corr_reg    <= {(P * MB_CORR) {1'b0}};
      mb_uncorr_reg  <= {(P * MB_UNCORR) {1'b0}};
      mb_fatal_reg   <= {P{1'b0}};
      ob_corr_reg    <= {P{1'b0}};
      ob_uncorr_reg  <= {P{1'b0}};
      ob_fatal_reg   <= {P{1'b0}};
      ob_broken_reg  <= {P{1'b0}};
      misalign_reg   <= 1'b0;
      stretch_reg    <= 1'b0;
      hold_reg       <= 1'b0;
    end else begin
      ing_valid_reg  <= ing_evt_valid;
      ing_class_reg  <= ing_evt_class;
      ing_drop_reg   <= ing_evt_drop;
      ing_reason_reg <= ing_evt_reason;
      eg_valid_reg   <= eg_evt_valid;
      eg_class_reg   <= eg_evt_class;
      kill_reg       <= out_evt_kill;
      skip_reg       <= out_evt_loss;
      late_reg       <= out_evt_late;
      gt_corr_reg    <= gt_corr_hit;
      gt_uncorr_reg  <= gt_uncorr_hit;
      ib_corr_reg    <= ib_corr_hit;
      ib_uncorr_reg  <= ib_uncorr_hit;
      ib_fatal_reg   <= ib_fatal_hit;
      mb_corr_reg    <= mb_corr_hit;
      mb_uncorr_reg  <= mb_uncorr_hit;
      mb_fatal_reg   <= mb_fatal;
      ob_corr_reg    <= ob_ecc_corr;
      ob_uncorr_reg  <= ob_ecc_uncorr;
      ob_fatal_reg   <= ob_fatal;
      ob_broken_reg  <= ob_list_broken;
      misalign_reg   <= slot_evt_misaligned;
      stretch_reg    <= slot_evt_stretch;
      hold_reg       <= sel_evt_hold;
    end
  end

  // ==========================================================================
  // Per-port counters
  // ==========================================================================
  genvar gp;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_port
      wire [DROP_W-1:0] reason;
      wire              header_ok;
      wire              admit;
      wire              drop;
      wire [       1:0] loss_step;
      reg  [ CNT_W-1:0] admit_h_reg;
      reg  [ CNT_W-1:0] admit_l_reg;
      reg  [ CNT_W-1:0] drop_h_reg;
      reg  [ CNT_W-1:0] drop_l_reg;
      reg  [ CNT_W-1:0] drop_err_reg;
      reg  [ CNT_W-1:0] tx_h_reg;
      reg  [ CNT_W-1:0] tx_l_reg;
      reg  [ CNT_W-1:0] loss_reg;

      // Drops after a good header count per class
      assign reason = ing_reason_reg[gp*DROP_W+:DROP_W];
      assign header_ok = (reason == `JX_DROP_ADMIT) || (reason == `JX_DROP_EMPTY) ||
          (reason == `JX_DROP_GROUP_ECC);
      assign admit = ing_valid_reg[gp] & ~ing_drop_reg[gp];
      assign drop = ing_valid_reg[gp] & ing_drop_reg[gp];
      assign loss_step = {1'b0, kill_reg[gp]} + {1'b0, skip_reg[gp]};

      always @(posedge clk) begin
        if (rst) begin
          admit_h_reg  <= {CNT_W{1'b0}};
          admit_l_reg  <= {CNT_W{1'b0}};
          drop_h_reg   <= {CNT_W{1'b0}};
          drop_l_reg   <= {CNT_W{1'b0}};
          drop_err_reg <= {CNT_W{1'b0}};
          tx_h_reg     <= {CNT_W{1'b0}};
          tx_l_reg     <= {CNT_W{1'b0}};
          loss_reg     <= {CNT_W{1'b0}};
        end else begin
          if (admit && !ing_class_reg[gp]) admit_h_reg <= admit_h_reg + 1'b1;
          if (admit && ing_class_reg[gp]) admit_l_reg <= admit_l_reg + 1'b1;
          if (drop && header_ok && !ing_class_reg[gp]) drop_h_reg <= drop_h_reg + 1'b1;
          if (drop && header_ok && ing_class_reg[gp]) drop_l_reg <= drop_l_reg + 1'b1;
          if (drop && !header_ok) drop_err_reg <= drop_err_reg + 1'b1;
          if (eg_valid_reg[gp] && !eg_class_reg[gp]) tx_h_reg <= tx_h_reg + 1'b1;
          if (eg_valid_reg[gp] && eg_class_reg[gp]) tx_l_reg <= tx_l_reg + 1'b1;
          if (loss_step != 2'd0) loss_reg <= loss_reg + {{(CNT_W - 2) {1'b0}}, loss_step};
        end
      end

      // Counter order follows the register offsets
      assign cnt_port[gp*PORT_CNTS*CNT_W+:PORT_CNTS*CNT_W] = {
        loss_reg, tx_l_reg, tx_h_reg, drop_err_reg, drop_l_reg, drop_h_reg, admit_l_reg, admit_h_reg
      };
    end
  endgenerate

  // ==========================================================================
  // ECC events per source
  // ==========================================================================
  // Every flag of the group table and of the input and middle buffers is a
  // separate error. An output buffer raises both of its pulses for one
  // uncorrectable list entry, so its pulses count once.
  wire [SOURCES-1:0] ecc_corr;
  wire [SOURCES-1:0] ecc_uncorr;
  wire [SOURCES-1:0] ecc_fatal;

  // Group table
  assign ecc_corr[0]   = |gt_corr_reg;
  assign ecc_uncorr[0] = |gt_uncorr_reg;
  assign ecc_fatal[0]  = 1'b0;

  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_source
      localparam integer IB = 1 + gp;
      localparam integer MB = 1 + P + gp;
      localparam integer OB = 1 + 2 * P + gp;

      // Input buffer
      assign ecc_corr[IB]   = |ib_corr_reg[gp*IB_CORR+:IB_CORR];
      assign ecc_uncorr[IB] = |ib_uncorr_reg[gp*IB_UNCORR+:IB_UNCORR];
      assign ecc_fatal[IB]  = |ib_fatal_reg[gp*IB_FATAL+:IB_FATAL];

      // Middle buffer
      assign ecc_corr[MB]   = |mb_corr_reg[gp*MB_CORR+:MB_CORR];
      assign ecc_uncorr[MB] = |mb_uncorr_reg[gp*MB_UNCORR+:MB_UNCORR];
      assign ecc_fatal[MB]  = mb_fatal_reg[gp];

      // Output buffer
      assign ecc_corr[OB]   = ob_corr_reg[gp];
      assign ecc_uncorr[OB] = ob_uncorr_reg[gp];
      assign ecc_fatal[OB]  = ob_fatal_reg[gp];
    end
  endgenerate

  // ==========================================================================
  // ECC totals
  // ==========================================================================
  // The flags are summed from their input registers and the sum is
  // registered before the 32-bit add.
  wire [   SOURCES-1:0] ecc_bad;
  wire [CORR_FLAGS-1:0] corr_flags;
  wire [ BAD_FLAGS-1:0] bad_flags;
  wire [CORR_SUM_W-1:0] corr_sum;
  wire [ BAD_SUM_W-1:0] bad_sum;
  reg  [CORR_SUM_W-1:0] corr_sum_reg;
  reg  [ BAD_SUM_W-1:0] bad_sum_reg;

  assign ecc_bad = ecc_uncorr | ecc_fatal;

  assign corr_flags = {ob_corr_reg, mb_corr_reg, ib_corr_reg, gt_corr_reg};
  assign bad_flags = {
    ob_broken_reg,
    ob_uncorr_reg,
    mb_fatal_reg,
    mb_uncorr_reg,
    ib_fatal_reg,
    ib_uncorr_reg,
    gt_uncorr_reg
  };

  jx_popcount #(
      .WIDTH  (CORR_FLAGS),
      .COUNT_W(CORR_SUM_W)
  ) u_corr_popcount (
      .bits (corr_flags),
      .count(corr_sum)
  );

  jx_popcount #(
      .WIDTH  (BAD_FLAGS),
      .COUNT_W(BAD_SUM_W)
  ) u_bad_popcount (
      .bits (bad_flags),
      .count(bad_sum)
  );

  always @(posedge clk) begin
    if (rst) begin
      corr_sum_reg <= {CORR_SUM_W{1'b0}};
      bad_sum_reg  <= {BAD_SUM_W{1'b0}};
    end else begin
      corr_sum_reg <= corr_sum;
      bad_sum_reg  <= bad_sum;
    end
  end

  // ==========================================================================
  // Global counters
  // ==========================================================================
  reg [GLOBAL_CNTS*CNT_W-1:0] global_cnt_reg;

  always @(posedge clk) begin
    if (rst) begin
      global_cnt_reg <= {(GLOBAL_CNTS * CNT_W) {1'b0}};
    end else begin
      if (misalign_reg)
        global_cnt_reg[CNT_MISALIGN*CNT_W+:CNT_W] <= global_cnt_reg[CNT_MISALIGN*CNT_W+:CNT_W] + 1'b1;
      if (stretch_reg)
        global_cnt_reg[CNT_STRETCH*CNT_W+:CNT_W] <= global_cnt_reg[CNT_STRETCH*CNT_W+:CNT_W] + 1'b1;
      if (hold_reg)
        global_cnt_reg[CNT_HOLD*CNT_W+:CNT_W] <= global_cnt_reg[CNT_HOLD*CNT_W+:CNT_W] + 1'b1;
      global_cnt_reg[CNT_ECC_CORR*CNT_W+:CNT_W] <= global_cnt_reg[CNT_ECC_CORR*CNT_W+:CNT_W] +
          {{(CNT_W - CORR_SUM_W) {1'b0}}, corr_sum_reg};
      global_cnt_reg[CNT_ECC_UNCORR*CNT_W+:CNT_W] <= global_cnt_reg[CNT_ECC_UNCORR*CNT_W+:CNT_W] +
          {{(CNT_W - BAD_SUM_W) {1'b0}}, bad_sum_reg};
    end
  end

  // ==========================================================================
  // ECC log
  // ==========================================================================
  // Several events in one cycle: fatal before uncorrectable before
  // corrected, then the lowest source id. The class is picked one cycle and
  // the lowest source found the next, through a prefix OR.
  reg     [SOURCES-1:0] pick_reg;
  reg                   pick_uncorr_reg;
  reg                   pick_fatal_reg;
  reg     [SOURCES-1:0] below;
  reg     [SOURCES-1:0] lowest;
  reg     [  SRC_W-1:0] log_src;
  reg     [  SRC_W-1:0] log_src_reg;
  reg                   log_uncorr_reg;
  reg                   log_fatal_reg;
  reg                   log_valid_reg;
  integer               li;

  always @(posedge clk) begin
    if (rst) begin
      pick_reg        <= {SOURCES{1'b0}};
      pick_uncorr_reg <= 1'b0;
      pick_fatal_reg  <= 1'b0;
    end else begin
      if (|ecc_fatal) pick_reg <= ecc_fatal;
      else if (|ecc_bad) pick_reg <= ecc_bad;
      else pick_reg <= ecc_corr;
      pick_uncorr_reg <= |ecc_bad;
      pick_fatal_reg  <= |ecc_fatal;
    end
  end

  always @(*) begin
    below = pick_reg << 1;
    for (li = 1; li < SOURCES; li = li * 2) below = below | (below << li);
    lowest  = pick_reg & ~below;
    log_src = {SRC_W{1'b0}};
    for (li = 0; li < SOURCES; li = li + 1)
    log_src = log_src | ({SRC_W{lowest[li]}} & source_id(li));
  end

  always @(posedge clk) begin
    if (rst) begin
      log_src_reg    <= {SRC_W{1'b0}};
      log_uncorr_reg <= 1'b0;
      log_fatal_reg  <= 1'b0;
      log_valid_reg  <= 1'b0;
    end else if (|pick_reg) begin
      log_src_reg    <= log_src;
      log_uncorr_reg <= pick_uncorr_reg;
      log_fatal_reg  <= pick_fatal_reg;
      log_valid_reg  <= 1'b1;
    end
  end

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================
  reg [CAUSES-1:0] cause_reg;

  always @(posedge clk) begin
    if (rst) begin
      cause_reg <= {CAUSES{1'b0}};
    end else begin
      cause_reg[INT_ECC_CORR]   <= |ecc_corr;
      cause_reg[INT_ECC_UNCORR] <= |ecc_bad;
      cause_reg[INT_FATAL]      <= |ecc_fatal;
      cause_reg[INT_KILL]       <= |kill_reg;
      cause_reg[INT_LOSS]       <= |skip_reg;
      cause_reg[INT_LATE]       <= |late_reg;
      cause_reg[INT_MISALIGN]   <= misalign_reg;
      cause_reg[INT_STRETCH]    <= stretch_reg;
      cause_reg[INT_HOLD]       <= hold_reg;
      cause_reg[INT_DROP]       <= |(ing_valid_reg & ing_drop_reg);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign cnt_global = global_cnt_reg;
  assign ecc_log = {log_valid_reg, {LOG_FILL_W{1'b0}}, log_fatal_reg, log_uncorr_reg, log_src_reg};
  assign int_cause = cause_reg;

endmodule
