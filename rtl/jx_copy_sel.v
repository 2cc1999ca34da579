// ============================================================================
// jx_copy_sel.v : largest-FCN-first copy selector
// ============================================================================

`include "jx_defs.vh"

module jx_copy_sel (
    input wire                   clk,
    input wire                   rst,
    input wire                   sc_start,
    input wire [`JX_PHASE_W-1:0] sc_phase,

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
  localparam integer SEGMENTS = 4;

  localparam [`JX_PHASE_W-1:0] PHASE_AGE = 3'd1;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST = 3'd5;

  localparam [CNT_W-1:0] AVAIL_MAX = `JX_MB_AVAIL_MAX;
  localparam [PW-1:0] PTR_LAST = {PW{1'b1}};

  // Capacity bound of each segment: a segment that stops at FCN b leaves less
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
  reg     [      NP*NQ-1:0] aged_reg;
  reg     [      NP*NQ-1:0] aged_next;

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
  reg     [         PW-1:0] dec_cnt_reg;
  reg     [         PW-1:0] dec_cnt_next;

  reg     [         PW-1:0] aged_ptr_reg;
  reg     [         PW-1:0] aged_ptr_next;
  reg     [     HOLD_W-1:0] hold_cnt_reg;
  reg     [     HOLD_W-1:0] hold_cnt_next;
  reg                       hold_valid_reg;
  reg                       hold_valid_next;
  reg     [         PW-1:0] hold_in_reg;
  reg     [         PW-1:0] hold_in_next;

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
  reg     [      NP*NQ-1:0] deq_hit;
  reg     [      NP*NQ-1:0] enq_hit;
  reg     [      CNT_W-1:0] count;

  always @* begin
    deq_hit   = {(NP * NQ) {1'b0}};
    enq_hit   = {(NP * NQ) {1'b0}};
    qcnt_next = qcnt_reg;
    ne_next   = ne_reg;
    aged_next = aged_reg;
    count     = {CNT_W{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      for (q = 0; q < NQ; q = q + 1) begin
        deq_hit[i*NQ+q] = commit & dec_valid_reg[i] & (dec_queue_reg[i*QW+:QW] == q[QW-1:0]);
        enq_hit[i*NQ+q] = enq_valid[i] & (enq_queue[i*QW+:QW] == q[QW-1:0]);
        count = qcnt_reg[(i*NQ+q)*CNT_W+:CNT_W];
        if (enq_hit[i*NQ+q] & ~deq_hit[i*NQ+q]) qcnt_next[(i*NQ+q)*CNT_W+:CNT_W] = count + 1'b1;
        if (deq_hit[i*NQ+q] & ~enq_hit[i*NQ+q]) qcnt_next[(i*NQ+q)*CNT_W+:CNT_W] = count - 1'b1;
        if (phase_snap) begin
          if (deq_hit[i*NQ+q]) ne_next[i*NQ+q] = |count[CNT_W-1:1];
          else ne_next[i*NQ+q] = |count;
          aged_next[i*NQ+q] = queue_aged[i*NQ+q] & ne_next[i*NQ+q] & ~deq_hit[i*NQ+q];
        end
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
        held = mbcnt_reg[m*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, commit & res_reg[m]};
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
      if (dec_cnt_reg == PTR_LAST) alloc_ptr_next = alloc_moved + 1'b1;
      else alloc_ptr_next = alloc_moved;
    end
  end

  // ==========================================================================
  // Age override
  // ==========================================================================
  reg [    NP-1:0] aged_any;
  reg [ NP*FW-1:0] aged_fcn;
  reg [    NP-1:0] aged_low;
  reg [    NP-1:0] aged_upper;
  reg [    PW-1:0] pick;
  reg [    NP-1:0] pick_oh;
  reg              pick_any;
  reg              pick_fits;
  reg [    FW-1:0] pick_fcn;
  reg              pick_low;
  reg [HOLD_W-1:0] in_a_row;
  reg              hold_now;
  reg              age_take;

  always @* begin
    aged_any   = {NP{1'b0}};
    aged_fcn   = {(NP * FW) {1'b0}};
    aged_low   = {NP{1'b0}};
    aged_upper = {NP{1'b0}};
    pick       = {PW{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      for (f = 1; f <= NP; f = f + 1) begin
        if (aged_reg[i*NQ+f-1] | aged_reg[i*NQ+NP+f-1]) begin
          aged_fcn[i*FW+:FW] = f[FW-1:0];
          aged_low[i] = ~aged_reg[i*NQ+f-1];
        end
      end
      aged_any[i]   = cfg_age_enable & (|aged_reg[i*NQ+:NQ]);
      aged_upper[i] = aged_any[i] & (i >= aged_ptr_reg);
    end
    for (i = NP - 1; i >= 0; i = i - 1) begin
      if (aged_any[i]) pick = i[PW-1:0];
    end
    for (i = NP - 1; i >= 0; i = i - 1) begin
      if (aged_upper[i]) pick = i[PW-1:0];
    end
    pick_any = |aged_any;
    pick_oh = {NP{1'b0}};
    pick_oh[pick] = 1'b1;
    pick_fcn = aged_fcn[pick*FW+:FW];
    pick_low = aged_low[pick];
    pick_fits = pick_fcn <= cap_reg;
    if (hold_valid_reg && hold_in_reg == pick) in_a_row = hold_cnt_reg;
    else in_a_row = {HOLD_W{1'b0}};
    hold_now = pick_any & ~pick_fits & (in_a_row < cfg_hold_limit);
    age_take = pick_any & pick_fits;
  end

  always @* begin
    aged_ptr_next   = aged_ptr_reg;
    hold_cnt_next   = hold_cnt_reg;
    hold_valid_next = hold_valid_reg;
    hold_in_next    = hold_in_reg;
    if (phase_age && pipe_reg) begin
      if (pick_any) aged_ptr_next = pick + 1'b1;
      hold_valid_next = hold_now;
      hold_in_next    = pick;
      if (hold_now) hold_cnt_next = in_a_row + 1'b1;
      else hold_cnt_next = {HOLD_W{1'b0}};
    end
  end

  // ==========================================================================
  // Segments
  // ==========================================================================
  // Segment s runs in phase s + 2 from the registers the stage before left.
  // The last segment feeds the decision registers directly.
  reg  [            NP-1:0] age_oh_reg;
  reg  [            QW-1:0] age_queue_reg;
  reg                       hold_reg;

  // Capacities of segments that a small configuration never builds stay unread
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [   SEGMENTS*FW-1:0] seg_cap_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   SEGMENTS*NP-1:0] seg_open_reg;
  reg  [   SEGMENTS*FW-1:0] seg_base_reg;
  reg  [   SEGMENTS*NP-1:0] res_sel_reg;
  reg  [   SEGMENTS*NP-1:0] res_low_reg;
  reg  [SEGMENTS*NP*FW-1:0] res_fcn_reg;
  reg  [SEGMENTS*NP*FW-1:0] res_before_reg;

  wire [   SEGMENTS*NP-1:0] seg_sel;
  wire [   SEGMENTS*NP-1:0] seg_low;
  wire [SEGMENTS*NP*FW-1:0] seg_fcn;
  wire [SEGMENTS*NP*FW-1:0] seg_before;
  wire [   SEGMENTS*FW-1:0] seg_used;
  wire [   SEGMENTS*FW-1:0] seg_left;

  reg  [         NP*NP-1:0] offer_any;
  reg  [         NP*NP-1:0] offer_high;
  reg  [         NP*NP-1:0] rot_high;
  reg  [         NP*NP-1:0] rot_low;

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

  genvar s;
  generate
    for (s = 0; s < SEGMENTS; s = s + 1) begin : g_seg
      if (seg_cap(s) > 0) begin : g_on
        jx_copy_sel_seg #(
            .NUM_PORTS(NP),
            .FCN_W    (FW),
            .MAX_CAP  (seg_cap(s)),
            .CAP_W    (FW)
        ) u_seg (
            .cap       (seg_cap_reg[s*FW+:FW]),
            .open_in   (seg_open_reg[s*NP+:NP]),
            .offer_any (offer_any),
            .offer_high(offer_high),
            .rot_high  (rot_high),
            .rot_low   (rot_low),
            .sel       (seg_sel[s*NP+:NP]),
            .sel_low   (seg_low[s*NP+:NP]),
            .sel_fcn   (seg_fcn[s*NP*FW+:NP*FW]),
            .sel_before(seg_before[s*NP*FW+:NP*FW]),
            .used      (seg_used[s*FW+:FW]),
            .cap_left  (seg_left[s*FW+:FW])
        );
      end else begin : g_off
        assign seg_sel[s*NP+:NP] = {NP{1'b0}};
        assign seg_low[s*NP+:NP] = {NP{1'b0}};
        assign seg_fcn[s*NP*FW+:NP*FW] = {(NP * FW) {1'b0}};
        assign seg_before[s*NP*FW+:NP*FW] = {(NP * FW) {1'b0}};
        assign seg_used[s*FW+:FW] = {FW{1'b0}};
        assign seg_left[s*FW+:FW] = {FW{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Decision merge
  // ==========================================================================
  // Offsets follow selection order: the age pick, then the segments, each
  // starting where the previous one ended.
  reg [   NP-1:0] pick_valid;
  reg [NP*QW-1:0] pick_queue;
  reg [NP*FW-1:0] pick_offset;
  reg [   NP-1:0] pick_walk;
  reg [   FW-1:0] total;
  reg [   NP-1:0] reserve;
  reg [   NP-1:0] sel_now;
  reg [   NP-1:0] low_now;
  reg [NP*FW-1:0] fcn_now;
  reg [NP*FW-1:0] before_now;
  reg [   PW-1:0] fcn_one;

  always @* begin
    pick_valid  = age_oh_reg;
    pick_queue  = {(NP * QW) {1'b0}};
    pick_offset = {(NP * FW) {1'b0}};
    pick_walk   = {NP{1'b0}};
    sel_now     = {NP{1'b0}};
    low_now     = {NP{1'b0}};
    fcn_now     = {(NP * FW) {1'b0}};
    before_now  = {(NP * FW) {1'b0}};
    fcn_one     = {PW{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      if (age_oh_reg[i]) pick_queue[i*QW+:QW] = age_queue_reg;
    end
    for (k = 0; k < SEGMENTS; k = k + 1) begin
      if (k == SEGMENTS - 1) begin
        sel_now    = seg_sel[k*NP+:NP];
        low_now    = seg_low[k*NP+:NP];
        fcn_now    = seg_fcn[k*NP*FW+:NP*FW];
        before_now = seg_before[k*NP*FW+:NP*FW];
      end else begin
        sel_now    = res_sel_reg[k*NP+:NP];
        low_now    = res_low_reg[k*NP+:NP];
        fcn_now    = res_fcn_reg[k*NP*FW+:NP*FW];
        before_now = res_before_reg[k*NP*FW+:NP*FW];
      end
      for (i = 0; i < NP; i = i + 1) begin
        if (sel_now[i]) begin
          fcn_one               = fcn_now[i*FW+:PW] - 1'b1;
          pick_valid[i]         = 1'b1;
          pick_walk[i]          = 1'b1;
          pick_queue[i*QW+:QW]  = {low_now[i], fcn_one};
          pick_offset[i*FW+:FW] = seg_base_reg[k*FW+:FW] + before_now[i*FW+:FW];
        end
      end
    end
    total = seg_base_reg[(SEGMENTS-1)*FW+:FW] + seg_used[(SEGMENTS-1)*FW+:FW];
    for (m = 0; m < NP; m = m + 1) begin
      reserve[m] = avail_reg[m] & (rank_reg[m*FW+:FW] < total);
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      qcnt_reg       <= {(NP * NQ * CNT_W) {1'b0}};
      ne_reg         <= {(NP * NQ) {1'b0}};
      aged_reg       <= {(NP * NQ) {1'b0}};
      mbcnt_reg      <= {(NP * CNT_W) {1'b0}};
      avail_reg      <= {NP{1'b0}};
      cap_reg        <= {FW{1'b0}};
      rank_reg       <= {(NP * FW) {1'b0}};
      lptr_reg       <= {(2 * NP * PW) {1'b0}};
      alloc_ptr_reg  <= {PW{1'b0}};
      dec_cnt_reg    <= {PW{1'b0}};
      aged_ptr_reg   <= {PW{1'b0}};
      hold_cnt_reg   <= {HOLD_W{1'b0}};
      hold_valid_reg <= 1'b0;
      hold_in_reg    <= {PW{1'b0}};
      pipe_reg       <= 1'b0;
      decided_reg    <= 1'b0;
    end else begin
      qcnt_reg       <= qcnt_next;
      ne_reg         <= ne_next;
      aged_reg       <= aged_next;
      mbcnt_reg      <= mbcnt_next;
      avail_reg      <= avail_next;
      cap_reg        <= cap_next;
      rank_reg       <= rank_next;
      lptr_reg       <= lptr_next;
      alloc_ptr_reg  <= alloc_ptr_next;
      dec_cnt_reg    <= dec_cnt_next;
      aged_ptr_reg   <= aged_ptr_next;
      hold_cnt_reg   <= hold_cnt_next;
      hold_valid_reg <= hold_valid_next;
      hold_in_reg    <= hold_in_next;
      if (phase_snap) pipe_reg <= 1'b1;
      if (phase_snap) decided_reg <= 1'b0;
      else if (phase_last) decided_reg <= pipe_reg;
    end
  end

  // Age stage and segment stages
  always @(posedge clk) begin
    if (rst) begin
      age_oh_reg     <= {NP{1'b0}};
      age_queue_reg  <= {QW{1'b0}};
      hold_reg       <= 1'b0;
      seg_cap_reg    <= {(SEGMENTS * FW) {1'b0}};
      seg_open_reg   <= {(SEGMENTS * NP) {1'b0}};
      seg_base_reg   <= {(SEGMENTS * FW) {1'b0}};
      res_sel_reg    <= {(SEGMENTS * NP) {1'b0}};
      res_low_reg    <= {(SEGMENTS * NP) {1'b0}};
      res_fcn_reg    <= {(SEGMENTS * NP * FW) {1'b0}};
      res_before_reg <= {(SEGMENTS * NP * FW) {1'b0}};
    end else begin
      if (phase_age) begin
        age_oh_reg  <= {NP{1'b0}};
        age_queue_reg <= {pick_low, pick_fcn[PW-1:0] - 1'b1};
        hold_reg    <= hold_now & pipe_reg;
        if (age_take & pipe_reg) age_oh_reg <= pick_oh;
        seg_base_reg[0+:FW] <= age_take ? pick_fcn : {FW{1'b0}};
        if (hold_now | ~pipe_reg) begin
          seg_cap_reg[0+:FW]  <= {FW{1'b0}};
          seg_open_reg[0+:NP] <= {NP{1'b0}};
        end else begin
          seg_cap_reg[0+:FW]  <= age_take ? cap_reg - pick_fcn : cap_reg;
          seg_open_reg[0+:NP] <= ~(pick_oh &{NP{age_take}});
        end
      end
      for (k = 0; k < SEGMENTS - 1; k = k + 1) begin
        if (sc_phase == k[`JX_PHASE_W-1:0] + 3'd2) begin
          res_sel_reg[k*NP+:NP]          <= seg_sel[k*NP+:NP];
          res_low_reg[k*NP+:NP]          <= seg_low[k*NP+:NP];
          res_fcn_reg[k*NP*FW+:NP*FW]    <= seg_fcn[k*NP*FW+:NP*FW];
          res_before_reg[k*NP*FW+:NP*FW] <= seg_before[k*NP*FW+:NP*FW];
          seg_cap_reg[(k+1)*FW+:FW]      <= seg_left[k*FW+:FW];
          seg_open_reg[(k+1)*NP+:NP]     <= seg_open_reg[k*NP+:NP] & ~seg_sel[k*NP+:NP];
          seg_base_reg[(k+1)*FW+:FW]     <= seg_base_reg[k*FW+:FW] + seg_used[k*FW+:FW];
        end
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
