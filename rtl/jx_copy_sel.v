// ============================================================================
// jx_copy_sel.v : largest-FCN-first copy selector
// ============================================================================

`include "jx_defs.vh"

module jx_copy_sel (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Configuration
    input wire        cfg_age_enable,
    input wire [11:0] cfg_hold_limit,

    // Queue state from the input buffer managers
    input wire [               `JX_NUM_PORTS-1:0] enq_valid,
    input wire [   `JX_NUM_PORTS*`JX_QUEUE_W-1:0] enq_queue,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] queue_aged,

    // Middle buffer releases and unused reservations
    input wire [`JX_NUM_PORTS-1:0] mb_release,
    input wire [`JX_NUM_PORTS-1:0] alloc_unused,

    // Decision, updated at sc_start and held for one scheduling cycle
    output wire [            `JX_NUM_PORTS-1:0] dec_valid,
    output wire [`JX_NUM_PORTS*`JX_QUEUE_W-1:0] dec_queue,
    output wire [  `JX_NUM_PORTS*`JX_FCN_W-1:0] dec_offset,
    output wire [               `JX_PORT_W-1:0] dec_ptr,
    output wire [            `JX_NUM_PORTS-1:0] dec_avail,
    output wire [                `JX_FCN_W-1:0] dec_total,

    // Events
    output wire evt_hold
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam integer NP = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer FW = `JX_FCN_W;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer HOLD_W = 12;
  localparam integer STAGES = 3;

  localparam [`JX_PHASE_W-1:0] PHASE_AGE = 3'd1;
  localparam [`JX_PHASE_W-1:0] PHASE_FIRST_B = 3'd2;
  localparam [`JX_PHASE_W-1:0] PHASE_SECOND_A = 3'd3;
  localparam [`JX_PHASE_W-1:0] PHASE_SECOND_B = 3'd4;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST = 3'd5;

  localparam [CNT_W-1:0] AVAIL_MAX = `JX_MB_AVAIL_MAX;

  // The allocation pointer takes its extra step after every fourth decision.
  // The step size comes from an LFSR, because a fixed step can be cancelled
  // by periodic traffic, which then pins a stalled output's copies to one
  // buffer.
  localparam integer STEP_W = 2;
  localparam [STEP_W-1:0] STEP_LAST = {STEP_W{1'b1}};
  localparam integer LFSR_W = 16;
  localparam [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam [LFSR_W-1:0] LFSR_TAPS = 16'hB400;

  // --------------------------------------------------------------------------
  // Phase register
  // --------------------------------------------------------------------------
  wire [`JX_PHASE_W-1:0] sc_phase;
  wire                   sc_start;
  wire                   sc_second_unused;
  wire                   slot_start_unused;

  jx_sc_grid u_grid (
      .clk           (clk),
      .rst           (rst),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .sc_phase      (sc_phase),
      .sc_start      (sc_start),
      .sc_second     (sc_second_unused),
      .slot_start    (slot_start_unused)
  );

  // Capacity bound of each segment. A segment that stops at FCN b leaves less
  // than b, and less than half of what it started with.
  function integer seg_cap;
    input integer seg;
    integer k;
    begin
      seg_cap = NP;
      for (k = 0; k < seg; k = k + 1) begin
        if (seg_cap > 0) seg_cap = (seg_cap - 1) / 2;
      end
    end
  endfunction

  integer                   i;
  integer                   m;
  integer                   q;
  integer                   f;
  integer                   c;

  // ==========================================================================
  // State
  // ==========================================================================
  reg     [NP*NQ*CNT_W-1:0] qcnt_reg;
  reg     [NP*NQ*CNT_W-1:0] qcnt_next;
  reg     [      NP*NQ-1:0] ne_reg;
  reg     [      NP*NQ-1:0] ne_next;
  reg     [      NP*NQ-1:0] aged_now;

  reg     [   NP*CNT_W-1:0] mbcnt_reg;
  reg     [   NP*CNT_W-1:0] mbcnt_next;
  reg     [         NP-1:0] avail_reg;
  reg     [         NP-1:0] avail_next;
  reg     [         FW-1:0] cap_reg;
  reg     [         FW-1:0] cap_next;
  reg     [      NP*FW-1:0] rank_reg;
  reg     [      NP*FW-1:0] rank_next;

  reg     [    2*NP*PW-1:0] lptr_reg;
  reg     [    2*NP*PW-1:0] lptr_next;
  reg     [         PW-1:0] alloc_ptr_reg;
  reg     [         PW-1:0] alloc_ptr_next;
  reg     [     STEP_W-1:0] dec_cnt_reg;
  reg     [     STEP_W-1:0] dec_cnt_next;
  reg     [     LFSR_W-1:0] step_lfsr_reg;
  reg     [     LFSR_W-1:0] step_lfsr_next;

  reg     [         PW-1:0] aged_ptr_reg;
  reg     [         PW-1:0] aged_ptr_next;
  reg     [     HOLD_W-1:0] hold_cnt_reg;
  reg     [     HOLD_W-1:0] hold_cnt_next;

  reg                       pipe_reg;
  reg                       decided_reg;

  // Decision registers, also read by the commit of the next scheduling cycle
  reg     [         NP-1:0] dec_valid_reg;
  reg     [      NP*QW-1:0] dec_queue_reg;
  reg     [      NP*FW-1:0] dec_offset_reg;
  reg     [         PW-1:0] dec_ptr_reg;
  reg     [         NP-1:0] dec_avail_reg;
  reg     [         FW-1:0] dec_total_reg;
  reg                       evt_hold_reg;
  reg     [         NP-1:0] res_reg;
  reg     [         NP-1:0] walk_reg;

  wire                      phase_snap = sc_start;
  wire                      phase_age = sc_phase == PHASE_AGE;
  wire                      phase_last = sc_phase == PHASE_LAST;
  wire                      commit = phase_snap & decided_reg;

  // ==========================================================================
  // Queue counts and snapshot
  // ==========================================================================
  // Enqueues are counted every cycle. The snapshot for the decision is taken
  // in phase 0 without that cycle's enqueue, which belongs to the next one.
  // Logic that is registered only in phase 0 looks at the pending dequeue
  // without sc_start.
  reg     [      NP*NQ-1:0] deq_due;
  reg     [      NP*NQ-1:0] deq_hit;
  reg     [      NP*NQ-1:0] enq_hit;
  reg     [      CNT_W-1:0] count;

  always @* begin
    deq_due   = {(NP * NQ) {1'b0}};
    deq_hit   = {(NP * NQ) {1'b0}};
    enq_hit   = {(NP * NQ) {1'b0}};
    qcnt_next = qcnt_reg;
    ne_next   = ne_reg;
    aged_now  = {(NP * NQ) {1'b0}};
    count     = {CNT_W{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      for (q = 0; q < NQ; q = q + 1) begin
        deq_due[i*NQ+q] = decided_reg & dec_valid_reg[i] & (dec_queue_reg[i*QW+:QW] == q[QW-1:0]);
        deq_hit[i*NQ+q] = phase_snap & deq_due[i*NQ+q];
        enq_hit[i*NQ+q] = enq_valid[i] & (enq_queue[i*QW+:QW] == q[QW-1:0]);
        count = qcnt_reg[(i*NQ+q)*CNT_W+:CNT_W];
        if (enq_hit[i*NQ+q] & ~deq_hit[i*NQ+q]) qcnt_next[(i*NQ+q)*CNT_W+:CNT_W] = count + 1'b1;
        if (deq_hit[i*NQ+q] & ~enq_hit[i*NQ+q]) qcnt_next[(i*NQ+q)*CNT_W+:CNT_W] = count - 1'b1;
        if (phase_snap) begin
          if (deq_due[i*NQ+q]) ne_next[i*NQ+q] = |count[CNT_W-1:1];
          else ne_next[i*NQ+q] = |count;
        end
        aged_now[i*NQ+q] = queue_aged[i*NQ+q] & (|count) & ~deq_due[i*NQ+q];
      end
    end
  end

  // ==========================================================================
  // Middle buffer counts and capacity
  // ==========================================================================
  reg [CNT_W-1:0] held;

  always @* begin
    mbcnt_next = mbcnt_reg;
    avail_next = avail_reg;
    cap_next   = cap_reg;
    held       = {CNT_W{1'b0}};
    if (phase_snap) begin
      cap_next = {FW{1'b0}};
      for (m = 0; m < NP; m = m + 1) begin
        held = mbcnt_reg[m*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, decided_reg & res_reg[m]};
        avail_next[m] = held <= AVAIL_MAX;
        cap_next = cap_next + {{(FW - 1) {1'b0}}, avail_next[m]};
        mbcnt_next[m*CNT_W+:CNT_W] = held - {{(CNT_W - 1) {1'b0}}, mb_release[m]} -
            {{(CNT_W - 1) {1'b0}}, alloc_unused[m]};
      end
    end
  end

  // Rank of each available buffer in rotation from the allocation pointer
  reg     [PW-1:0] pos_m;
  reg     [PW-1:0] pos_k;
  integer          k;

  always @* begin
    rank_next = rank_reg;
    pos_m     = {PW{1'b0}};
    pos_k     = {PW{1'b0}};
    if (phase_age) begin
      for (m = 0; m < NP; m = m + 1) begin
        rank_next[m*FW+:FW] = {FW{1'b0}};
        pos_m = m[PW-1:0] - alloc_ptr_reg;
        for (k = 0; k < NP; k = k + 1) begin
          pos_k = k[PW-1:0] - alloc_ptr_reg;
          if (avail_reg[k] && pos_k < pos_m) rank_next[m*FW+:FW] = rank_next[m*FW+:FW] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Pointer updates of the previous decision
  // ==========================================================================
  // The new pointer is one past the last member of the mask in rotation from
  // the old pointer, that is the highest member below it, else the highest.
  function [PW-1:0] past_last;
    input [NP-1:0] mask;
    input [PW-1:0] ptr;
    integer b;
    reg found_low;
    begin
      past_last = ptr;
      found_low = 1'b0;
      for (b = 0; b < NP; b = b + 1) begin
        if (mask[b] && b >= ptr && !found_low) past_last = b[PW-1:0] + 1'b1;
      end
      for (b = 0; b < NP; b = b + 1) begin
        if (mask[b] && b < ptr) begin
          past_last = b[PW-1:0] + 1'b1;
          found_low = 1'b1;
        end
      end
    end
  endfunction

  reg [NP-1:0] level_mask;
  reg [PW-1:0] alloc_moved;

  always @* begin
    lptr_next      = lptr_reg;
    alloc_ptr_next = alloc_ptr_reg;
    dec_cnt_next   = dec_cnt_reg;
    step_lfsr_next = step_lfsr_reg;
    level_mask     = {NP{1'b0}};
    alloc_moved    = alloc_ptr_reg;
    if (commit) begin
      for (f = 1; f <= NP; f = f + 1) begin
        for (c = 0; c < 2; c = c + 1) begin
          for (i = 0; i < NP; i = i + 1) begin
            level_mask[i] = walk_reg[i] && dec_queue_reg[i*QW+QW-1] == c[0] &&
                dec_queue_reg[i*QW+:PW] == f[PW-1:0] - 1'b1;
          end
          lptr_next[((f-1)*2+c)*PW+:PW] = past_last(level_mask, lptr_reg[((f-1)*2+c)*PW+:PW]);
        end
      end
      alloc_moved  = past_last(res_reg, dec_ptr_reg);
      dec_cnt_next = dec_cnt_reg + 1'b1;
      if (dec_cnt_reg == STEP_LAST) begin
        alloc_ptr_next = alloc_moved + step_lfsr_reg[PW-1:0];
        step_lfsr_next = (step_lfsr_reg >> 1) ^ (step_lfsr_reg[0] ? LFSR_TAPS : {LFSR_W{1'b0}});
      end else begin
        alloc_ptr_next = alloc_moved;
      end
    end
  end

  // ==========================================================================
  // Age override
  // ==========================================================================
  // The candidate is picked in phase 0 from the flags just sampled, and
  // checked against the capacity in phase 1. The enable is applied in phase 1,
  // so the candidate is looked for whether or not the override is on. The
  // configuration is registered here first to keep the register file's paths
  // out of the first segment, so a write counts from one cycle later.
  reg [   NP-1:0] aged_any;
  reg [NP*FW-1:0] aged_fcn;
  reg [   NP-1:0] aged_low;
  reg [   NP-1:0] aged_upper;
  reg [   PW-1:0] pick;
  reg [   FW-1:0] pick_fcn;
  reg             pick_low;

  always @* begin
    aged_any   = {NP{1'b0}};
    aged_fcn   = {(NP * FW) {1'b0}};
    aged_low   = {NP{1'b0}};
    aged_upper = {NP{1'b0}};
    pick       = {PW{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      for (f = 1; f <= NP; f = f + 1) begin
        if (aged_now[i*NQ+f-1] | aged_now[i*NQ+NP+f-1]) begin
          aged_fcn[i*FW+:FW] = f[FW-1:0];
          aged_low[i] = ~aged_now[i*NQ+f-1];
        end
      end
      aged_any[i]   = |aged_now[i*NQ+:NQ];
      aged_upper[i] = aged_any[i] & (i >= aged_ptr_reg);
    end
    for (i = NP - 1; i >= 0; i = i - 1) begin
      if (aged_any[i]) pick = i[PW-1:0];
    end
    for (i = NP - 1; i >= 0; i = i - 1) begin
      if (aged_upper[i]) pick = i[PW-1:0];
    end
    pick_fcn = aged_fcn[pick*FW+:FW];
    pick_low = aged_low[pick];
  end

  reg              age_enable_reg;
  reg [HOLD_W-1:0] hold_limit_reg;
  reg              cand_any_reg;
  reg [    PW-1:0] cand_reg;
  reg [    FW-1:0] cand_fcn_reg;
  reg              cand_low_reg;

  reg [    NP-1:0] cand_oh;
  reg              cand_any;
  reg              cand_fits;
  reg              hold_now;
  reg              age_take;
  reg              seg_none;
  reg [    FW-1:0] first_cap;
  reg [    NP-1:0] first_open;

  always @* begin
    cand_oh           = {NP{1'b0}};
    cand_oh[cand_reg] = 1'b1;
    cand_any          = age_enable_reg & cand_any_reg;
    cand_fits         = cand_fcn_reg <= cap_reg;
    hold_now          = cand_any & ~cand_fits & (hold_cnt_reg < hold_limit_reg);
    age_take          = cand_any & cand_fits;
    // A hold empties the first segment at its stage register, where the late
    // hold compare costs one gate.
    seg_none          = hold_now | ~pipe_reg;
    if (age_take) first_cap = cap_reg - cand_fcn_reg;
    else first_cap = cap_reg;
    first_open = ~(cand_oh &{NP{age_take}});
  end

  always @* begin
    aged_ptr_next = aged_ptr_reg;
    hold_cnt_next = hold_cnt_reg;
    if (phase_age && pipe_reg) begin
      if (cand_any) aged_ptr_next = cand_reg + 1'b1;
      if (hold_now) hold_cnt_next = hold_cnt_reg + 1'b1;
      else hold_cnt_next = {HOLD_W{1'b0}};
    end
  end

  // ==========================================================================
  // Segments
  // ==========================================================================
  // The first two segments take two phases each, the first starting in phase
  // 1 beside the age check. What they leave is at most seg_cap(2), three at
  // 16 ports, and the tail walks it to the end in phase 5.
  localparam integer CAP_FIRST = seg_cap(0);
  localparam integer CAP_SECOND = seg_cap(1);
  localparam integer CAP_TAIL = seg_cap(2);

  reg  [       NP-1:0] age_oh_reg;
  reg  [       QW-1:0] age_queue_reg;
  reg                  hold_reg;

  // Capacity, open inputs and offset base at the start of each stage. The
  // first capacity is kept for the checkers only, and a small configuration
  // builds no tail to read the last ones.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [STAGES*FW-1:0] seg_cap_reg;
  reg  [STAGES*NP-1:0] seg_open_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [STAGES*FW-1:0] seg_base_reg;

  // Results of the two pipelined segments
  reg  [     2*NP-1:0] res_sel_reg;
  reg  [     2*NP-1:0] res_low_reg;
  reg  [  2*NP*FW-1:0] res_fcn_reg;
  reg  [  2*NP*FW-1:0] res_before_reg;
  reg  [     2*FW-1:0] res_used_reg;

  wire [     3*NP-1:0] seg_sel;
  wire [     3*NP-1:0] seg_low;
  wire [  3*NP*FW-1:0] seg_fcn;
  wire [  3*NP*FW-1:0] seg_before;
  wire [     3*FW-1:0] seg_used;
  wire [     2*FW-1:0] seg_left;

  reg  [    NP*NP-1:0] offer_any;
  reg  [    NP*NP-1:0] offer_high;
  reg  [    NP*NP-1:0] rot_high;
  reg  [    NP*NP-1:0] rot_low;

  always @* begin
    for (i = 0; i < NP; i = i + 1) begin
      for (f = 1; f <= NP; f = f + 1) begin
        offer_high[i*NP+f-1] = ne_reg[i*NQ+f-1];
        offer_any[i*NP+f-1]  = ne_reg[i*NQ+f-1] | ne_reg[i*NQ+NP+f-1];
        rot_high[(f-1)*NP+i] = i >= lptr_reg[((f-1)*2)*PW+:PW];
        rot_low[(f-1)*NP+i]  = i >= lptr_reg[((f-1)*2+1)*PW+:PW];
      end
    end
  end

  jx_copy_sel_seg #(
      .NUM_PORTS(NP),
      .FCN_W    (FW),
      .MAX_CAP  (CAP_FIRST),
      .CAP_W    (FW)
  ) u_first (
      .clk       (clk),
      .rst       (rst),
      .load      (phase_age),
      .skip      (seg_none),
      .cap       (first_cap),
      .open_in   (first_open),
      .offer_any (offer_any),
      .offer_high(offer_high),
      .rot_high  (rot_high),
      .rot_low   (rot_low),
      .sel       (seg_sel[0+:NP]),
      .sel_low   (seg_low[0+:NP]),
      .sel_fcn   (seg_fcn[0+:NP*FW]),
      .sel_before(seg_before[0+:NP*FW]),
      .used      (seg_used[0+:FW]),
      .cap_left  (seg_left[0+:FW])
  );

  generate
    if (CAP_SECOND > 0) begin : g_second
      jx_copy_sel_seg #(
          .NUM_PORTS(NP),
          .FCN_W    (FW),
          .MAX_CAP  (CAP_SECOND),
          .CAP_W    (FW)
      ) u_second (
          .clk       (clk),
          .rst       (rst),
          .load      (sc_phase == PHASE_SECOND_A),
          .skip      (1'b0),
          .cap       (seg_cap_reg[FW+:FW]),
          .open_in   (seg_open_reg[NP+:NP]),
          .offer_any (offer_any),
          .offer_high(offer_high),
          .rot_high  (rot_high),
          .rot_low   (rot_low),
          .sel       (seg_sel[NP+:NP]),
          .sel_low   (seg_low[NP+:NP]),
          .sel_fcn   (seg_fcn[NP*FW+:NP*FW]),
          .sel_before(seg_before[NP*FW+:NP*FW]),
          .used      (seg_used[FW+:FW]),
          .cap_left  (seg_left[FW+:FW])
      );
    end else begin : g_no_second
      assign seg_sel[NP+:NP] = {NP{1'b0}};
      assign seg_low[NP+:NP] = {NP{1'b0}};
      assign seg_fcn[NP*FW+:NP*FW] = {(NP * FW) {1'b0}};
      assign seg_before[NP*FW+:NP*FW] = {(NP * FW) {1'b0}};
      assign seg_used[FW+:FW] = {FW{1'b0}};
      assign seg_left[FW+:FW] = {FW{1'b0}};
    end

    if (CAP_TAIL > 0) begin : g_tail
      jx_copy_sel_tail #(
          .NUM_PORTS(NP),
          .FCN_W    (FW),
          .MAX_CAP  (CAP_TAIL),
          .CAP_W    (FW)
      ) u_tail (
          .cap       (seg_cap_reg[2*FW+:FW]),
          .open_in   (seg_open_reg[2*NP+:NP]),
          .offer_any (offer_any),
          .offer_high(offer_high),
          .rot_high  (rot_high),
          .rot_low   (rot_low),
          .sel       (seg_sel[2*NP+:NP]),
          .sel_low   (seg_low[2*NP+:NP]),
          .sel_fcn   (seg_fcn[2*NP*FW+:NP*FW]),
          .sel_before(seg_before[2*NP*FW+:NP*FW]),
          .used      (seg_used[2*FW+:FW])
      );
    end else begin : g_no_tail
      assign seg_sel[2*NP+:NP] = {NP{1'b0}};
      assign seg_low[2*NP+:NP] = {NP{1'b0}};
      assign seg_fcn[2*NP*FW+:NP*FW] = {(NP * FW) {1'b0}};
      assign seg_before[2*NP*FW+:NP*FW] = {(NP * FW) {1'b0}};
      assign seg_used[2*FW+:FW] = {FW{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Decision merge
  // ==========================================================================
  // Offsets follow selection order: the age pick, then the segments, each
  // starting where the previous one ended. The reservation compare is made
  // for every count the tail can add, so that the tail only picks one.
  localparam integer TAIL_MAX = 3;

  reg [             NP-1:0] pick_valid;
  reg [          NP*QW-1:0] pick_queue;
  reg [          NP*FW-1:0] pick_offset;
  reg [             NP-1:0] pick_walk;
  reg [             FW-1:0] tail_base;
  reg [             FW-1:0] total;
  reg [             FW-1:0] total_if;
  reg [(TAIL_MAX+1)*NP-1:0] below_if;
  reg [             NP-1:0] reserve;
  reg [             NP-1:0] sel_now;
  reg [             NP-1:0] low_now;
  reg [          NP*FW-1:0] fcn_now;
  reg [          NP*FW-1:0] before_now;
  reg [             FW-1:0] base_now;
  reg [             PW-1:0] fcn_one;

  always @* begin
    pick_valid  = age_oh_reg;
    pick_queue  = {(NP * QW) {1'b0}};
    pick_offset = {(NP * FW) {1'b0}};
    pick_walk   = {NP{1'b0}};
    sel_now     = {NP{1'b0}};
    low_now     = {NP{1'b0}};
    fcn_now     = {(NP * FW) {1'b0}};
    before_now  = {(NP * FW) {1'b0}};
    base_now    = {FW{1'b0}};
    fcn_one     = {PW{1'b0}};
    tail_base   = seg_base_reg[FW+:FW] + res_used_reg[FW+:FW];
    for (i = 0; i < NP; i = i + 1) begin
      if (age_oh_reg[i]) pick_queue[i*QW+:QW] = age_queue_reg;
    end
    for (k = 0; k < STAGES; k = k + 1) begin
      if (k == STAGES - 1) begin
        sel_now    = seg_sel[k*NP+:NP];
        low_now    = seg_low[k*NP+:NP];
        fcn_now    = seg_fcn[k*NP*FW+:NP*FW];
        before_now = seg_before[k*NP*FW+:NP*FW];
        base_now   = tail_base;
      end else begin
        sel_now    = res_sel_reg[k*NP+:NP];
        low_now    = res_low_reg[k*NP+:NP];
        fcn_now    = res_fcn_reg[k*NP*FW+:NP*FW];
        before_now = res_before_reg[k*NP*FW+:NP*FW];
        base_now   = seg_base_reg[k*FW+:FW];
      end
      for (i = 0; i < NP; i = i + 1) begin
        if (sel_now[i]) begin
          fcn_one               = fcn_now[i*FW+:PW] - 1'b1;
          pick_valid[i]         = 1'b1;
          pick_walk[i]          = 1'b1;
          pick_queue[i*QW+:QW]  = {low_now[i], fcn_one};
          pick_offset[i*FW+:FW] = base_now + before_now[i*FW+:FW];
        end
      end
    end

    total    = tail_base + seg_used[2*FW+:FW];
    total_if = {FW{1'b0}};
    below_if = {((TAIL_MAX + 1) * NP) {1'b0}};
    for (k = 0; k <= TAIL_MAX; k = k + 1) begin
      total_if = tail_base + k[FW-1:0];
      for (m = 0; m < NP; m = m + 1) begin
        below_if[k*NP+m] = avail_reg[m] & (rank_reg[m*FW+:FW] < total_if);
      end
    end
    reserve = {NP{1'b0}};
    for (k = 0; k <= TAIL_MAX; k = k + 1) begin
      if (seg_used[2*FW+:FW] == k[FW-1:0]) reserve = below_if[k*NP+:NP];
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      qcnt_reg      <= {(NP * NQ * CNT_W) {1'b0}};
      ne_reg        <= {(NP * NQ) {1'b0}};
      mbcnt_reg     <= {(NP * CNT_W) {1'b0}};
      avail_reg     <= {NP{1'b0}};
      cap_reg       <= {FW{1'b0}};
      rank_reg      <= {(NP * FW) {1'b0}};
      lptr_reg      <= {(2 * NP * PW) {1'b0}};
      alloc_ptr_reg <= {PW{1'b0}};
      dec_cnt_reg   <= {STEP_W{1'b0}};
      step_lfsr_reg <= LFSR_SEED;
      aged_ptr_reg  <= {PW{1'b0}};
      hold_cnt_reg  <= {HOLD_W{1'b0}};
      pipe_reg      <= 1'b0;
      decided_reg   <= 1'b0;
    end else begin
      qcnt_reg      <= qcnt_next;
      ne_reg        <= ne_next;
      mbcnt_reg     <= mbcnt_next;
      avail_reg     <= avail_next;
      cap_reg       <= cap_next;
      rank_reg      <= rank_next;
      lptr_reg      <= lptr_next;
      alloc_ptr_reg <= alloc_ptr_next;
      dec_cnt_reg   <= dec_cnt_next;
      step_lfsr_reg <= step_lfsr_next;
      aged_ptr_reg  <= aged_ptr_next;
      hold_cnt_reg  <= hold_cnt_next;
      if (phase_snap) pipe_reg <= 1'b1;
      if (phase_snap) decided_reg <= 1'b0;
      else if (phase_last) decided_reg <= pipe_reg;
    end
  end

  // Age candidate, age stage and segment stages
  always @(posedge clk) begin
    if (rst) begin
      age_enable_reg <= 1'b0;
      hold_limit_reg <= {HOLD_W{1'b0}};
      cand_any_reg   <= 1'b0;
      cand_reg       <= {PW{1'b0}};
      cand_fcn_reg   <= {FW{1'b0}};
      cand_low_reg   <= 1'b0;
      age_oh_reg     <= {NP{1'b0}};
      age_queue_reg  <= {QW{1'b0}};
      hold_reg       <= 1'b0;
      seg_cap_reg    <= {(STAGES * FW) {1'b0}};
      seg_open_reg   <= {(STAGES * NP) {1'b0}};
      seg_base_reg   <= {(STAGES * FW) {1'b0}};
      res_sel_reg    <= {(2 * NP) {1'b0}};
      res_low_reg    <= {(2 * NP) {1'b0}};
      res_fcn_reg    <= {(2 * NP * FW) {1'b0}};
      res_before_reg <= {(2 * NP * FW) {1'b0}};
      res_used_reg   <= {(2 * FW) {1'b0}};
    end else begin
      age_enable_reg <= cfg_age_enable;
      hold_limit_reg <= cfg_hold_limit;
      if (phase_snap) begin
        cand_any_reg <= |aged_any;
        cand_reg     <= pick;
        cand_fcn_reg <= pick_fcn;
        cand_low_reg <= pick_low;
      end
      if (phase_age) begin
        age_oh_reg    <= {NP{1'b0}};
        age_queue_reg <= {cand_low_reg, cand_fcn_reg[PW-1:0] - 1'b1};
        hold_reg      <= hold_now & pipe_reg;
        if (age_take & pipe_reg) age_oh_reg <= cand_oh;
        seg_base_reg[0+:FW] <= age_take ? cand_fcn_reg : {FW{1'b0}};
        seg_cap_reg[0+:FW]  <= seg_none ? {FW{1'b0}} : first_cap;
        seg_open_reg[0+:NP] <= seg_none ? {NP{1'b0}} : first_open;
      end
      if (sc_phase == PHASE_FIRST_B) begin
        res_sel_reg[0+:NP]       <= seg_sel[0+:NP];
        res_low_reg[0+:NP]       <= seg_low[0+:NP];
        res_fcn_reg[0+:NP*FW]    <= seg_fcn[0+:NP*FW];
        res_before_reg[0+:NP*FW] <= seg_before[0+:NP*FW];
        res_used_reg[0+:FW]      <= seg_used[0+:FW];
        seg_cap_reg[FW+:FW]      <= seg_left[0+:FW];
        seg_open_reg[NP+:NP]     <= seg_open_reg[0+:NP] & ~seg_sel[0+:NP];
      end
      if (sc_phase == PHASE_SECOND_A) begin
        seg_base_reg[FW+:FW] <= seg_base_reg[0+:FW] + res_used_reg[0+:FW];
      end
      if (sc_phase == PHASE_SECOND_B) begin
        res_sel_reg[NP+:NP]          <= seg_sel[NP+:NP];
        res_low_reg[NP+:NP]          <= seg_low[NP+:NP];
        res_fcn_reg[NP*FW+:NP*FW]    <= seg_fcn[NP*FW+:NP*FW];
        res_before_reg[NP*FW+:NP*FW] <= seg_before[NP*FW+:NP*FW];
        res_used_reg[FW+:FW]         <= seg_used[FW+:FW];
        seg_cap_reg[2*FW+:FW]        <= seg_left[FW+:FW];
        seg_open_reg[2*NP+:NP]       <= seg_open_reg[NP+:NP] & ~seg_sel[NP+:NP];
      end
    end
  end

  // Decision outputs, loaded at the end of phase 5
  always @(posedge clk) begin
    if (rst) begin
      dec_valid_reg  <= {NP{1'b0}};
      dec_queue_reg  <= {(NP * QW) {1'b0}};
      dec_offset_reg <= {(NP * FW) {1'b0}};
      dec_ptr_reg    <= {PW{1'b0}};
      dec_avail_reg  <= {NP{1'b0}};
      dec_total_reg  <= {FW{1'b0}};
      evt_hold_reg   <= 1'b0;
      res_reg        <= {NP{1'b0}};
      walk_reg       <= {NP{1'b0}};
    end else begin
      evt_hold_reg <= 1'b0;
      if (phase_last && pipe_reg) begin
        dec_valid_reg  <= pick_valid;
        dec_queue_reg  <= pick_queue;
        dec_offset_reg <= pick_offset;
        dec_ptr_reg    <= alloc_ptr_reg;
        dec_avail_reg  <= avail_reg;
        dec_total_reg  <= total;
        evt_hold_reg   <= hold_reg;
        res_reg        <= reserve;
        walk_reg       <= pick_walk;
      end
    end
  end

  assign dec_valid  = dec_valid_reg;
  assign dec_queue  = dec_queue_reg;
  assign dec_offset = dec_offset_reg;
  assign dec_ptr    = dec_ptr_reg;
  assign dec_avail  = dec_avail_reg;
  assign dec_total  = dec_total_reg;
  assign evt_hold   = evt_hold_reg;

endmodule
