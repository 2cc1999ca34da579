// ============================================================================
// jx_copy_sel_sva.sv : copy selector decision and state checks
// ============================================================================

`include "jx_defs.vh"

module jx_copy_sel_sva (
    input wire                                                   clk,
    input wire                                                   rst,
    input wire                                                   sc_start,
    input wire [                                `JX_PHASE_W-1:0] sc_phase,
    // Mirrored ports that no check reads
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                                                   cfg_age_enable,
    input wire [                                           11:0] cfg_hold_limit,
    input wire [                              `JX_NUM_PORTS-1:0] enq_valid,
    input wire [                  `JX_NUM_PORTS*`JX_QUEUE_W-1:0] enq_queue,
    input wire [               `JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] queue_aged,
    input wire [                              `JX_NUM_PORTS-1:0] mb_release,
    input wire [                              `JX_NUM_PORTS-1:0] alloc_unused,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                              `JX_NUM_PORTS-1:0] dec_valid,
    input wire [                  `JX_NUM_PORTS*`JX_QUEUE_W-1:0] dec_queue,
    input wire [                    `JX_NUM_PORTS*`JX_FCN_W-1:0] dec_offset,
    input wire [                                 `JX_PORT_W-1:0] dec_ptr,
    input wire [                              `JX_NUM_PORTS-1:0] dec_avail,
    input wire [                                  `JX_FCN_W-1:0] dec_total,
    input wire                                                   evt_hold,
    // Internal state
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES*`JX_CELL_CNT_W-1:0] qcnt_reg,
    input wire [               `JX_NUM_PORTS*`JX_CELL_CNT_W-1:0] mbcnt_reg,
    input wire [                                3*`JX_FCN_W-1:0] seg_cap_reg,
    input wire [                                3*`JX_FCN_W-1:0] seg_used,
    input wire [                                  `JX_FCN_W-1:0] cap_reg,
    input wire [                              `JX_NUM_PORTS-1:0] avail_reg,
    input wire [                                           15:0] step_lfsr_reg
);

  localparam integer NP = `JX_NUM_PORTS;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer FW = `JX_FCN_W;
  localparam integer PW = `JX_PORT_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer STAGES = 3;

  function automatic integer seg_cap(input integer seg);
    integer c;
    c = NP;
    for (int k = 0; k < seg; k++) if (c > 0) c = (c - 1) / 2;
    return c;
  endfunction

  // ==========================================================================
  // Decision shape
  // ==========================================================================
  int fcn_sum;
  int avail_count;
  int fcn_i;
  int fcn_j;
  int off_i;
  int off_j;
  int total;
  logic overlap;
  logic [`JX_NUM_PORTS*(1+`JX_QUEUE_W+`JX_FCN_W)+`JX_PORT_W+`JX_FCN_W-1:0] dec_word;
  logic outside;
  logic empty_pick;

  assign dec_word = {dec_valid, dec_queue, dec_offset, dec_total, dec_ptr};

  always_comb begin
    fcn_sum     = 0;
    avail_count = 0;
    fcn_i       = 0;
    fcn_j       = 0;
    off_i       = 0;
    off_j       = 0;
    total       = int'(dec_total);
    overlap     = 1'b0;
    outside     = 1'b0;
    empty_pick  = 1'b0;
    for (int m = 0; m < NP; m++) avail_count += int'(dec_avail[m]);
    for (int i = 0; i < NP; i++) begin
      fcn_i = int'(dec_queue[i*QW+:PW]) + 1;
      off_i = int'(dec_offset[i*FW+:FW]);
      if (dec_valid[i]) begin
        fcn_sum += fcn_i;
        if (off_i + fcn_i > total) outside = 1'b1;
        if (qcnt_reg[(i*NQ+int'(dec_queue[i*QW+:QW]))*CNT_W+:CNT_W] == '0) empty_pick = 1'b1;
        for (int j = 0; j < NP; j++) begin
          fcn_j = int'(dec_queue[j*QW+:PW]) + 1;
          off_j = int'(dec_offset[j*FW+:FW]);
          if (j != i && dec_valid[j] && off_i < off_j + fcn_j && off_j < off_i + fcn_i)
            overlap = 1'b1;
        end
      end
    end
  end

  // Checked in phase 0, when the decision is fresh and not yet committed
  a_total_is_sum :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> fcn_sum == total);

  a_total_fits :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> total <= avail_count);

  // Offsets give every selected cell its own run of buffers
  a_offsets_disjoint :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> !overlap && !outside);

  a_valid_nonempty :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> !empty_pick);

  a_hold_empty :
  assert property (@(posedge clk) disable iff (rst) evt_hold |-> dec_valid == '0 && dec_total == '0);

  a_ptr_range :
  assert property (@(posedge clk) disable iff (rst) int'(dec_ptr) < NP);

  // Decisions change only at the end of phase 5
  a_dec_stable :
  assert property (@(posedge clk) disable iff (rst) sc_phase != 3'd5 |=> $stable(dec_word));

  // ==========================================================================
  // State
  // ==========================================================================
  logic mb_over;
  int   avail_ones;

  assign avail_ones = $countones(avail_reg);

  always_comb begin
    mb_over = 1'b0;
    for (int m = 0; m < NP; m++) if (int'(mbcnt_reg[m*CNT_W+:CNT_W]) > `JX_CELLS) mb_over = 1'b1;
  end

  a_mb_count_range :
  assert property (@(posedge clk) disable iff (rst) !mb_over);

  // An LFSR at zero stays there, and every extra pointer step would be 0
  a_step_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (rst) step_lfsr_reg != '0);

  a_cap_is_avail :
  assert property (@(posedge clk) disable iff (rst) sc_phase == 3'd1 |-> int'(cap_reg) == avail_ones);

  // Each segment starts below its capacity bound and uses no more than it.
  // The first segment's capacity is registered in phase 1, the second's in
  // phase 2 and the tail's in phase 4, and each is used up in the phase after
  // its last stage.
  localparam logic [3*3-1:0] CAP_PHASE = {3'd5, 3'd3, 3'd2};
  localparam logic [3*3-1:0] USE_PHASE = {3'd5, 3'd4, 3'd2};

  generate
    for (genvar s = 0; s < STAGES; s++) begin : g_seg
      a_seg_bound :
      assert property (@(posedge clk) disable iff (rst)
          sc_phase == CAP_PHASE[s*3+:3] |-> int'(seg_cap_reg[s*FW+:FW]) <= seg_cap(
          s
      ));

      a_seg_used :
      assert property (@(posedge clk) disable iff (rst)
          sc_phase == USE_PHASE[s*3+:3] |-> seg_used[s*FW+:FW] <= seg_cap_reg[s*FW+:FW]);
    end
  endgenerate

endmodule

bind jx_copy_sel jx_copy_sel_sva u_sva (
    .clk           (clk),
    .rst           (rst),
    .sc_start      (sc_start),
    .sc_phase      (sc_phase),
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
    .evt_hold      (evt_hold),
    .qcnt_reg      (qcnt_reg),
    .mbcnt_reg     (mbcnt_reg),
    .seg_cap_reg   (seg_cap_reg),
    .seg_used      (seg_used),
    .cap_reg       (cap_reg),
    .avail_reg     (avail_reg),
    .step_lfsr_reg (step_lfsr_reg)
);
