// ============================================================================
// jx_ibm.v : input buffer manager, cell store and FCN queues
// ============================================================================

`include "jx_defs.vh"
`include "jx_reg_defs.vh"

module jx_ibm (
    input wire                      clk,
    input wire                      rst,
    input wire [   `JX_PHASE_W-1:0] sc_phase_next,
    input wire                      sc_second_next,
    input wire [`JX_SC_COUNT_W-1:0] sc_count,

    // Configuration
    input wire [`JX_AGE_W-1:0] cfg_age_limit,

    // Free list
    output wire                  free_valid,
    output wire [`JX_CELL_W-1:0] free_cell,
    input  wire                  free_take,

    // Word writes from the ingress port
    input  wire                      s_ibw_valid,
    output wire                      s_ibw_ready,
    input  wire [    `JX_CELL_W-1:0] s_ibw_cell,
    input  wire [`JX_WORD_IDX_W-1:0] s_ibw_word,
    input  wire [    `JX_WORD_W-1:0] s_ibw_data,

    // Enqueue and release
    input wire                     enq_valid,
    input wire [   `JX_CELL_W-1:0] enq_cell,
    input wire                     enq_class,
    input wire [    `JX_FCN_W-1:0] enq_fcn,
    input wire [`JX_NUM_PORTS-1:0] enq_fanout,
    input wire                     rel_valid,
    input wire [   `JX_CELL_W-1:0] rel_cell,

    // Stored cells per class
    output wire [`JX_NUM_CLASSES*`JX_CELL_CNT_W-1:0] count,

    // Queue state to the copy selector
    output wire                      sel_enq_valid,
    output wire [   `JX_QUEUE_W-1:0] sel_enq_queue,
    output wire [`JX_NUM_QUEUES-1:0] queue_aged,

    // Decision, held for the allocation cycle
    input  wire                     dq_valid,
    input  wire [  `JX_QUEUE_W-1:0] dq_queue,
    output wire [`JX_NUM_PORTS-1:0] head_fanout,

    // Congestion counts of a cell lost with its descriptor
    output wire                     ret_valid,
    output wire                     ret_class,
    output wire [`JX_NUM_PORTS-1:0] ret_fanout,

    // Cell read in the copy cycle
    output wire                  rd_word_valid,
    output wire [`JX_WORD_W-1:0] rd_word,
    output wire                  rd_word_poison,

    // Error injection and events
    input  wire [   `JX_INJ_IB_ARRAYS-1:0] inj_arm,
    input  wire [   `JX_INJ_PATTERN_W-1:0] inj_pattern,
    output wire [  `JX_IB_CORR_CHECKS-1:0] evt_corr_hit,
    output wire [`JX_IB_UNCORR_CHECKS-1:0] evt_uncorr_hit,
    output wire [ `JX_IB_FATAL_CHECKS-1:0] evt_fatal_hit
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer P = `JX_NUM_PORTS;
  localparam integer ARRAYS = `JX_INJ_IB_ARRAYS;
  localparam integer PAT_W = `JX_INJ_PATTERN_W;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer CW = `JX_CELL_W;
  localparam integer CELLS = `JX_CELLS;
  localparam integer WW = `JX_WORD_W;
  localparam integer WORDS = `JX_WORDS;
  localparam integer WIW = `JX_WORD_IDX_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer SCW = `JX_SC_COUNT_W;
  localparam integer FCN_W = `JX_FCN_W;
  localparam integer AGE_W = `JX_AGE_W;
  localparam integer CLASSES = `JX_NUM_CLASSES;
  localparam integer FAN_CHECK_W = `JX_SECDED_CHECK_W(P);
  localparam integer FAN_CODE_W = P + FAN_CHECK_W;
  localparam integer LINK_CHECK_W = `JX_SECDED_CHECK_W(CW);
  localparam integer LINK_CODE_W = CW + LINK_CHECK_W;
  localparam integer DESC_W = 2 * FAN_CODE_W;
  localparam integer ROW_W = CW - 1;
  localparam integer SKID_DEPTH = 2;
  localparam integer SKID_W = CW + WW;
  localparam integer SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam integer RING_CNT_W = CW + 1;

  localparam [`JX_PHASE_W-1:0] PHASE_UNLINK = 3'd1;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST_READ = 3'd3;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST = `JX_SC_CYCLES - 1;
  localparam integer LAST_PAIR = CELLS - 2;
  localparam [CW-1:0] INIT_LAST = LAST_PAIR[CW-1:0];
  localparam [CW-1:0] INIT_STEP = 2;
  localparam [CNT_W-1:0] COUNT_ONE = 1;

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

  integer             q;
  integer             c;

  // --------------------------------------------------------------------------
  // Enqueue stage
  // --------------------------------------------------------------------------
  reg                 enq_valid_reg;
  reg     [   CW-1:0] enq_cell_reg;
  reg     [   QW-1:0] enq_queue_reg;
  reg     [    P-1:0] enq_fanout_reg;

  wire    [FCN_W-1:0] enq_level = enq_fcn - 1'b1;
  wire                enq_level_unused = enq_level[FCN_W-1];

  always @(posedge clk) begin
    if (rst) enq_valid_reg <= 1'b0;
    else enq_valid_reg <= enq_valid;
  end

  always @(posedge clk) begin
    enq_cell_reg   <= enq_cell;
    enq_queue_reg  <= {enq_class, enq_level[QW-2:0]};
    enq_fanout_reg <= enq_fanout;
  end

  wire enq_class_reg = enq_queue_reg[QW-1];

  assign sel_enq_valid = enq_valid_reg;
  assign sel_enq_queue = enq_queue_reg;

  // --------------------------------------------------------------------------
  // Dequeue and copy stages
  // --------------------------------------------------------------------------
  // The head is taken in phase 0 and unlinked in phase 1 of the allocation
  // cycle. The copy stage is loaded in phase 5, so it is stable through any
  // idle phases and the whole copy cycle.
  reg           alloc_valid_reg;
  reg  [CW-1:0] alloc_cell_reg;
  reg  [QW-1:0] alloc_queue_reg;
  reg           copy_valid_reg;
  reg  [CW-1:0] copy_cell_reg;
  reg           copy_class_reg;

  reg  [CW-1:0] head_reg                                                  [0:NQ-1];

  wire [CW-1:0] head_cell = head_reg[dq_queue];
  wire          deq_read = sc_start && dq_valid;
  wire          deq_step = alloc_valid_reg && (sc_phase == PHASE_UNLINK);
  wire          readout = copy_valid_reg && (sc_phase == PHASE_LAST_READ);

  always @(posedge clk) begin
    if (rst) begin
      alloc_valid_reg <= 1'b0;
      copy_valid_reg  <= 1'b0;
    end else begin
      if (sc_start) alloc_valid_reg <= dq_valid;
      if (sc_phase == PHASE_LAST) copy_valid_reg <= alloc_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (sc_start) begin
      alloc_cell_reg  <= head_cell;
      alloc_queue_reg <= dq_queue;
    end
    if (sc_phase == PHASE_LAST) begin
      copy_cell_reg  <= alloc_cell_reg;
      copy_class_reg <= alloc_queue_reg[QW-1];
    end
  end

  // --------------------------------------------------------------------------
  // Error injection
  // --------------------------------------------------------------------------
  // Each armed array flips the pattern into the low bits of its next write.
  reg  [     ARRAYS-1:0] inj_armed_reg;
  wire [     ARRAYS-1:0] inj_write;
  wire [ FAN_CODE_W-1:0] desc_flip;
  wire [ FAN_CODE_W-1:0] copy_flip;
  wire [LINK_CODE_W-1:0] link_flip;
  wire [LINK_CODE_W-1:0] free_flip;
  wire [         WW-1:0] data_flip;

  assign desc_flip = inj_armed_reg[`JX_INJ_DESC] ?
      {{(FAN_CODE_W - PAT_W) {1'b0}}, inj_pattern} : {FAN_CODE_W{1'b0}};
  assign copy_flip = inj_armed_reg[`JX_INJ_COPY] ?
      {{(FAN_CODE_W - PAT_W) {1'b0}}, inj_pattern} : {FAN_CODE_W{1'b0}};
  assign link_flip = inj_armed_reg[`JX_INJ_LINK] ?
      {{(LINK_CODE_W - PAT_W) {1'b0}}, inj_pattern} : {LINK_CODE_W{1'b0}};
  assign free_flip = inj_armed_reg[`JX_INJ_FREE] ?
      {{(LINK_CODE_W - PAT_W) {1'b0}}, inj_pattern} : {LINK_CODE_W{1'b0}};
  assign data_flip = inj_armed_reg[`JX_INJ_DATA] ?
      {{(WW - PAT_W) {1'b0}}, inj_pattern} : {WW{1'b0}};

  always @(posedge clk) begin
    if (rst) inj_armed_reg <= {ARRAYS{1'b0}};
    else inj_armed_reg <= inj_arm | (inj_armed_reg & ~inj_write);
  end

  // --------------------------------------------------------------------------
  // Descriptor and link arrays
  // --------------------------------------------------------------------------
  // Both arrays are read in phase 0 at the head that the decision names, so
  // the words are ready for the unlink in phase 1. The descriptor and its
  // second copy share one RAM word.
  reg  [          CW-1:0] tail_reg       [0:NQ-1];
  reg  [    NQ*CNT_W-1:0] qcount_reg;

  wire [ FAN_CHECK_W-1:0] enq_fan_check;
  wire [LINK_CHECK_W-1:0] enq_link_check;

  jx_secded_enc #(
      .DATA_W(P)
  ) u_desc_enc (
      .data_in  (enq_fanout_reg),
      .check_out(enq_fan_check)
  );

  jx_secded_enc #(
      .DATA_W(CW)
  ) u_link_enc (
      .data_in  (enq_cell_reg),
      .check_out(enq_link_check)
  );

  wire [CW-1:0] enq_tail = tail_reg[enq_queue_reg];
  wire [CNT_W-1:0] enq_count = qcount_reg[enq_queue_reg*CNT_W+:CNT_W];
  wire enq_link = enq_valid_reg && (enq_count != {CNT_W{1'b0}});

  // The link written behind a tail that leaves in the same cycle is never
  // read, so it does not use up an armed link injection.
  wire enq_link_dead = enq_link && deq_step && (alloc_queue_reg == enq_queue_reg) && (enq_count == COUNT_ONE);

  // Descriptor and second copy
  wire [FAN_CODE_W-1:0] enq_fan_code = {enq_fan_check, enq_fanout_reg};
  wire [DESC_W-1:0] desc_wdata = {enq_fan_code ^ copy_flip, enq_fan_code ^ desc_flip};
  wire [DESC_W-1:0] desc_rdata;

  jx_tp_ram #(
      .DEPTH(CELLS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk  (clk),
      .re   (deq_read),
      .raddr(head_cell),
      .rdata(desc_rdata),
      .we   (enq_valid_reg),
      .waddr(enq_cell_reg),
      .wdata(desc_wdata)
  );

  // An enqueue behind a one-cell queue writes the link of the head in the
  // cycle that reads it. The read is then dropped and the written word is
  // taken from a register instead, because the RAM returns no defined data.
  reg link_bypass_reg;
  reg [LINK_CODE_W-1:0] link_held_reg;
  wire [LINK_CODE_W-1:0] link_wdata = {enq_link_check, enq_cell_reg} ^ link_flip;
  wire [LINK_CODE_W-1:0] link_rdata;
  wire link_hit = enq_link && (enq_tail == head_cell);

  jx_tp_ram #(
      .DEPTH(CELLS),
      .WIDTH(LINK_CODE_W)
  ) u_link_ram (
      .clk  (clk),
      .re   (deq_read && !link_hit),
      .raddr(head_cell),
      .rdata(link_rdata),
      .we   (enq_link),
      .waddr(enq_tail),
      .wdata(link_wdata)
  );

  always @(posedge clk) begin
    if (rst) link_bypass_reg <= 1'b0;
    else if (deq_read) link_bypass_reg <= link_hit;
  end

  always @(posedge clk) begin
    if (deq_read && link_hit) link_held_reg <= link_wdata;
  end

  // Decode for the unlink
  wire [FAN_CODE_W-1:0] desc_word = desc_rdata[FAN_CODE_W-1:0];
  wire [LINK_CODE_W-1:0] link_word = link_bypass_reg ? link_held_reg : link_rdata;
  wire [P-1:0] desc_fanout;
  wire [FAN_CHECK_W-1:0] desc_check_unused;
  wire desc_corr;
  wire desc_uncorr;
  wire [CW-1:0] link_next;
  wire [LINK_CHECK_W-1:0] link_check_unused;
  wire link_corr;
  wire link_uncorr;

  jx_secded_dec #(
      .DATA_W(P)
  ) u_desc_dec (
      .data_in   (desc_word[P-1:0]),
      .check_in  (desc_word[FAN_CODE_W-1:P]),
      .data_out  (desc_fanout),
      .check_out (desc_check_unused),
      .err_corr  (desc_corr),
      .err_uncorr(desc_uncorr)
  );

  jx_secded_dec #(
      .DATA_W(CW)
  ) u_link_dec (
      .data_in   (link_word[CW-1:0]),
      .check_in  (link_word[LINK_CODE_W-1:CW]),
      .data_out  (link_next),
      .check_out (link_check_unused),
      .err_corr  (link_corr),
      .err_uncorr(link_uncorr)
  );

  // Second copy of the fanout, used only when the descriptor is destroyed
  wire [FAN_CODE_W-1:0] copy_word = desc_rdata[DESC_W-1:FAN_CODE_W];
  wire [P-1:0] copy_fanout;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FAN_CHECK_W-1:0] copy_check_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  wire copy_corr;
  wire copy_uncorr;

  jx_secded_dec #(
      .DATA_W(P)
  ) u_copy_dec (
      .data_in   (copy_word[P-1:0]),
      .check_in  (copy_word[FAN_CODE_W-1:P]),
      .data_out  (copy_fanout),
      .check_out (copy_check_unused),
      .err_corr  (copy_corr),
      .err_uncorr(copy_uncorr)
  );

  wire desc_lost = deq_step && desc_uncorr;

  // Head fanout, valid phases 2 to 5. A destroyed descriptor gives no copies,
  // and the copy returns the congestion counts of the lost cell.
  reg [P-1:0] head_fanout_reg;
  reg ret_valid_reg;
  reg ret_class_reg;
  reg [P-1:0] ret_fanout_reg;

  always @(posedge clk) begin
    if (rst) begin
      head_fanout_reg <= {P{1'b0}};
      ret_valid_reg   <= 1'b0;
      ret_class_reg   <= 1'b0;
      ret_fanout_reg  <= {P{1'b0}};
    end else begin
      if (sc_phase == PHASE_UNLINK)
        head_fanout_reg <= (alloc_valid_reg && !desc_uncorr) ? desc_fanout : {P{1'b0}};
      ret_valid_reg  <= desc_lost && !copy_uncorr;
      ret_class_reg  <= alloc_queue_reg[QW-1];
      ret_fanout_reg <= copy_fanout;
    end
  end

  assign head_fanout = head_fanout_reg;
  assign ret_valid   = ret_valid_reg;
  assign ret_class   = ret_class_reg;
  assign ret_fanout  = ret_fanout_reg;

  // --------------------------------------------------------------------------
  // Queue heads, tails and counts
  // --------------------------------------------------------------------------
  // A dequeue of a one-cell queue that meets an enqueue of the same queue
  // hands the head straight to the arriving cell, because its link was
  // written into the leaving cell.
  reg [CW-1:0] head_next[0:NQ-1];
  reg [CNT_W-1:0] qcount_next[0:NQ-1];
  reg [NQ-1:0] head_change;
  reg [NQ-1:0] deq_link_used;
  reg enq_hit;
  reg deq_hit;

  always @* begin
    for (q = 0; q < NQ; q = q + 1) begin
      enq_hit = enq_valid_reg && (enq_queue_reg == q[QW-1:0]);
      deq_hit = deq_step && (alloc_queue_reg == q[QW-1:0]);
      head_next[q] = head_reg[q];
      qcount_next[q] = qcount_reg[q*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, enq_hit} -
          {{(CNT_W - 1) {1'b0}}, deq_hit};
      head_change[q] = 1'b0;
      deq_link_used[q] = 1'b0;
      if (deq_hit) begin
        head_change[q] = 1'b1;
        if (qcount_reg[q*CNT_W+:CNT_W] != COUNT_ONE) begin
          head_next[q] = link_next;
          deq_link_used[q] = 1'b1;
        end else begin
          head_next[q] = enq_cell_reg;
        end
      end else if (enq_hit && (qcount_reg[q*CNT_W+:CNT_W] == {CNT_W{1'b0}})) begin
        head_change[q] = 1'b1;
        head_next[q]   = enq_cell_reg;
      end
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < NQ; q = q + 1) begin
      if (rst) begin
        head_reg[q] <= {CW{1'b0}};
        tail_reg[q] <= {CW{1'b0}};
      end else begin
        head_reg[q] <= head_next[q];
        if (enq_valid_reg && (enq_queue_reg == q[QW-1:0])) tail_reg[q] <= enq_cell_reg;
      end
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < NQ; q = q + 1) begin
      if (rst) qcount_reg[q*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
      else qcount_reg[q*CNT_W+:CNT_W] <= qcount_next[q];
    end
  end

  // --------------------------------------------------------------------------
  // Head age
  // --------------------------------------------------------------------------
  // The flag is registered, so it is computed against the sc_count of the
  // next cycle. After phase 5 that is one more, which holds for the cycle
  // that begins the next SC (idle cycles are never sampled). Against that
  // count a new head has waited 0 SCs, or 1 after phase 5, so it starts aged
  // only when the adjusted limit is 0. The flag is sticky while the head
  // stays, so a stamp a full sc_count wrap behind still reads as aged.
  reg [SCW-1:0] stamp_reg[0:NQ-1];
  reg [NQ-1:0] aged_reg;
  reg [NQ-1:0] aged_next;
  reg [SCW-1:0] head_age;

  wire count_ahead = (sc_phase == PHASE_LAST) || (sc_phase == `JX_PHASE_IDLE);
  wire [AGE_W-1:0] limit_ahead = (cfg_age_limit == {AGE_W{1'b0}}) ? {AGE_W{1'b0}} :
      cfg_age_limit - 1'b1;
  wire [AGE_W-1:0] age_limit = count_ahead ? limit_ahead : cfg_age_limit;

  always @(posedge clk) begin
    for (q = 0; q < NQ; q = q + 1) begin
      if (rst) stamp_reg[q] <= {SCW{1'b0}};
      else if (head_change[q]) stamp_reg[q] <= sc_count;
    end
  end

  always @* begin
    for (q = 0; q < NQ; q = q + 1) begin
      head_age = sc_count - stamp_reg[q];
      aged_next[q] = (qcount_next[q] != {CNT_W{1'b0}}) && (head_change[q] ?
          (age_limit == {AGE_W{1'b0}}) :
          (aged_reg[q] || (head_age >= {{(SCW - AGE_W) {1'b0}}, age_limit})));
    end
  end

  always @(posedge clk) begin
    if (rst) aged_reg <= {NQ{1'b0}};
    else aged_reg <= aged_next;
  end

  assign queue_aged = aged_reg;

  // --------------------------------------------------------------------------
  // Stored cells per class
  // --------------------------------------------------------------------------
  reg [CNT_W-1:0] class_count_reg[0:CLASSES-1];

  always @(posedge clk) begin
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (rst) class_count_reg[c] <= {CNT_W{1'b0}};
      else
        class_count_reg[c] <= class_count_reg[c] +
            {{(CNT_W - 1) {1'b0}}, enq_valid_reg && (enq_class_reg == c[0])} -
            {{(CNT_W - 1) {1'b0}}, readout && (copy_class_reg == c[0])};
    end
  end

  genvar gk;
  generate
    for (gk = 0; gk < CLASSES; gk = gk + 1) begin : g_count
      assign count[gk*CNT_W+:CNT_W] = class_count_reg[gk];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Free list
  // --------------------------------------------------------------------------
  // A ring of encoded cell numbers with two push ports (a release and a read
  // out can meet), a fetch stage and a one-entry output stage. After reset a
  // sweep pushes every cell, two per cycle. The ring is split by the low bit
  // of its position into two RAMs, so the two pushes of a cycle always land
  // in different RAMs.
  reg [CW-1:0] ring_rd_ptr_reg;
  reg [CW-1:0] ring_wr_ptr_reg;
  reg [RING_CNT_W-1:0] ring_count_reg;
  reg init_reg;
  reg [CW-1:0] init_cell_reg;
  reg fetch_valid_reg;
  reg fetch_bank_reg;
  reg free_valid_reg;
  reg [CW-1:0] free_cell_reg;

  wire push_a = init_reg || rel_valid || readout;
  wire push_b = init_reg || (rel_valid && readout);
  wire [CW-1:0] push_a_cell = init_reg ? init_cell_reg : (rel_valid ? rel_cell : copy_cell_reg);
  wire [         CW-1:0] push_b_cell = init_reg ? (init_cell_reg | {{(CW - 1) {1'b0}}, 1'b1}) : copy_cell_reg;
  wire [LINK_CHECK_W-1:0] push_a_check;
  wire [LINK_CHECK_W-1:0] push_b_check;
  wire pop = fetch_valid_reg && (!free_valid_reg || free_take);
  // No cell is handed out before the sweep ends, so no release can meet it
  wire ring_fetch = !init_reg && (ring_count_reg != {RING_CNT_W{1'b0}}) &&
      (!fetch_valid_reg || pop);

  jx_secded_enc #(
      .DATA_W(CW)
  ) u_push_a_enc (
      .data_in  (push_a_cell),
      .check_out(push_a_check)
  );

  jx_secded_enc #(
      .DATA_W(CW)
  ) u_push_b_enc (
      .data_in  (push_b_cell),
      .check_out(push_b_check)
  );

  wire [        ROW_W-1:0] ring_wr_row = ring_wr_ptr_reg[CW-1:1];
  wire [        ROW_W-1:0] ring_next_row = ring_wr_row + {{(ROW_W - 1) {1'b0}}, ring_wr_ptr_reg[0]};
  wire [  LINK_CODE_W-1:0] push_a_word = {push_a_check, push_a_cell} ^ free_flip;
  wire [  LINK_CODE_W-1:0] push_b_word = {push_b_check, push_b_cell};
  wire [2*LINK_CODE_W-1:0] ring_rdata;

  // Ring banks
  genvar gr;
  generate
    for (gr = 0; gr < 2; gr = gr + 1) begin : g_ring_bank
      wire write_a = push_a && (ring_wr_ptr_reg[0] == gr);
      wire write_b = push_b && (ring_wr_ptr_reg[0] != gr);

      jx_tp_ram #(
          .DEPTH(CELLS / 2),
          .WIDTH(LINK_CODE_W)
      ) u_ring_ram (
          .clk  (clk),
          .re   (ring_fetch && (ring_rd_ptr_reg[0] == gr)),
          .raddr(ring_rd_ptr_reg[CW-1:1]),
          .rdata(ring_rdata[gr*LINK_CODE_W+:LINK_CODE_W]),
          .we   (write_a || write_b),
          .waddr(write_a ? ring_wr_row : ring_next_row),
          .wdata(write_a ? push_a_word : push_b_word)
      );
    end
  endgenerate

  // Fetched entry
  wire [LINK_CODE_W-1:0] ring_word = ring_rdata[fetch_bank_reg*LINK_CODE_W+:LINK_CODE_W];
  wire [CW-1:0] ring_cell;
  wire [LINK_CHECK_W-1:0] ring_check_unused;
  wire ring_corr;
  wire ring_uncorr;

  jx_secded_dec #(
      .DATA_W(CW)
  ) u_ring_dec (
      .data_in   (ring_word[CW-1:0]),
      .check_in  (ring_word[LINK_CODE_W-1:CW]),
      .data_out  (ring_cell),
      .check_out (ring_check_unused),
      .err_corr  (ring_corr),
      .err_uncorr(ring_uncorr)
  );

  always @(posedge clk) begin
    if (rst) begin
      ring_rd_ptr_reg <= {CW{1'b0}};
      ring_wr_ptr_reg <= {CW{1'b0}};
      ring_count_reg  <= {RING_CNT_W{1'b0}};
      init_reg        <= 1'b1;
      init_cell_reg   <= {CW{1'b0}};
      fetch_valid_reg <= 1'b0;
      fetch_bank_reg  <= 1'b0;
      free_valid_reg  <= 1'b0;
    end else begin
      ring_wr_ptr_reg <= ring_wr_ptr_reg + {{(CW - 1) {1'b0}}, push_a} + {{(CW - 1) {1'b0}}, push_b};
      if (ring_fetch) ring_rd_ptr_reg <= ring_rd_ptr_reg + 1'b1;
      ring_count_reg <= ring_count_reg + {{(RING_CNT_W - 1) {1'b0}}, push_a} +
          {{(RING_CNT_W - 1) {1'b0}}, push_b} - {{(RING_CNT_W - 1) {1'b0}}, ring_fetch};
      if (init_reg) begin
        init_cell_reg <= init_cell_reg + INIT_STEP;
        if (init_cell_reg == INIT_LAST) init_reg <= 1'b0;
      end
      if (ring_fetch) begin
        fetch_valid_reg <= 1'b1;
        fetch_bank_reg  <= ring_rd_ptr_reg[0];
      end else if (pop) begin
        fetch_valid_reg <= 1'b0;
      end
      if (pop) free_valid_reg <= 1'b1;
      else if (free_take) free_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pop) free_cell_reg <= ring_cell;
  end

  assign free_valid = free_valid_reg;
  assign free_cell  = free_cell_reg;

  // --------------------------------------------------------------------------
  // Cell store
  // --------------------------------------------------------------------------
  // Bank b is read one cycle ahead of phase b of the copy cycle (bank 0 in
  // phase 5 of the allocation cycle), so word b is corrected in phase b and
  // leaves from a register in phase b+1. The SEC-DED correction then stays
  // off the crossbar path. Ingress words wait in a small skid per bank and
  // are written in any other cycle.
  reg                 rd_valid_reg;
  reg  [      WW-1:0] rd_word_reg;
  reg                 rd_poison_reg;

  wire [   WORDS-1:0] skid_ready;
  wire [   WORDS-1:0] skid_valid;
  wire [   WORDS-1:0] bank_read;
  wire [   WORDS-1:0] bank_write;
  wire [   WORDS-1:0] inj_bank;
  wire [WW*WORDS-1:0] bank_rdata;
  wire                ibw_push = s_ibw_valid && s_ibw_ready;

  assign s_ibw_ready = &skid_ready;

  // Injection lands on the lowest bank written in the cycle
  assign inj_bank = bank_write & ~(bank_write - 1'b1);

  genvar gb;
  generate
    for (gb = 0; gb < WORDS; gb = gb + 1) begin : g_bank
      wire [SKID_W-1:0] skid_data;
      wire [SKID_CNT_W-1:0] skid_count_unused;
      reg [WW-1:0] flip;
      wire [CW-1:0] bank_addr;

      jx_fifo #(
          .WIDTH(SKID_W),
          .DEPTH(SKID_DEPTH)
      ) u_skid (
          .clk    (clk),
          .rst    (rst),
          .s_valid(ibw_push && (s_ibw_word == gb)),
          .s_ready(skid_ready[gb]),
          .s_data ({s_ibw_cell, s_ibw_data}),
          .m_valid(skid_valid[gb]),
          .m_ready(!bank_read[gb]),
          .m_data (skid_data),
          .count  (skid_count_unused)
      );

      if (gb == 0) begin : g_first
        assign bank_read[gb] = alloc_valid_reg && (sc_phase == PHASE_LAST);
        assign bank_addr = alloc_cell_reg;
      end else begin : g_next
        assign bank_read[gb] = copy_valid_reg && (sc_phase == gb - 1);
        assign bank_addr = copy_cell_reg;
      end

      assign bank_write[gb] = skid_valid[gb] && !bank_read[gb];

      always @* begin
        flip = inj_bank[gb] ? data_flip : {WW{1'b0}};
      end

      jx_sp_ram #(
          .DEPTH(CELLS),
          .WIDTH(WW)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_read[gb] || bank_write[gb]),
          .we   (!bank_read[gb]),
          .addr (bank_read[gb] ? bank_addr : skid_data[SKID_W-1:WW]),
          .wdata(skid_data[WW-1:0] ^ flip),
          .rdata(bank_rdata[gb*WW+:WW])
      );
    end
  endgenerate

  assign inj_write[`JX_INJ_DATA] = |bank_write;
  assign inj_write[`JX_INJ_DESC] = enq_valid_reg;
  assign inj_write[`JX_INJ_COPY] = enq_valid_reg;
  assign inj_write[`JX_INJ_LINK] = enq_link && !enq_link_dead;
  assign inj_write[`JX_INJ_FREE] = push_a;

  // Correction in phase b, word out in phase b+1
  wire          word_due = copy_valid_reg && (sc_phase <= PHASE_LAST_READ);
  wire [WW-1:0] word_fixed;
  wire          data_corr;
  wire          data_uncorr;

  jx_word_dec u_word_dec (
      .word_in   (bank_rdata[sc_phase[WIW-1:0]*WW+:WW]),
      .word_out  (word_fixed),
      .err_corr  (data_corr),
      .err_uncorr(data_uncorr)
  );

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg  <= 1'b0;
      rd_poison_reg <= 1'b0;
    end else begin
      rd_valid_reg  <= word_due;
      rd_poison_reg <= word_due && data_uncorr;
    end
  end

  always @(posedge clk) begin
    rd_word_reg <= word_fixed;
  end

  assign rd_word_valid  = rd_valid_reg;
  assign rd_word        = rd_word_reg;
  assign rd_word_poison = rd_poison_reg;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  // Phase 1 can check a word, the descriptor or its second copy, a link and
  // a free-list entry in the same cycle. Each check has its own flag, and
  // jx_ctrl adds them up.
  localparam integer CORR_CHECKS = `JX_IB_CORR_CHECKS;
  localparam integer UNCORR_CHECKS = `JX_IB_UNCORR_CHECKS;
  localparam integer FATAL_CHECKS = `JX_IB_FATAL_CHECKS;

  reg [CORR_CHECKS-1:0] corr_hit_reg;
  reg [UNCORR_CHECKS-1:0] uncorr_hit_reg;
  reg [FATAL_CHECKS-1:0] fatal_hit_reg;

  wire link_used = |deq_link_used;

  // Checks by kind
  wire [CORR_CHECKS-1:0] corr_found = {
    word_due && data_corr,
    deq_step && desc_corr,
    desc_lost && copy_corr,
    link_used && link_corr,
    pop && ring_corr
  };
  wire [UNCORR_CHECKS-1:0] uncorr_found = {word_due && data_uncorr, deq_step && desc_uncorr};
  wire [FATAL_CHECKS-1:0] fatal_found = {
    desc_lost && copy_uncorr, link_used && link_uncorr, pop && ring_uncorr
  };

  always @(posedge clk) begin
    if (rst) begin
      corr_hit_reg   <= {CORR_CHECKS{1'b0}};
      uncorr_hit_reg <= {UNCORR_CHECKS{1'b0}};
      fatal_hit_reg  <= {FATAL_CHECKS{1'b0}};
    end else begin
      corr_hit_reg   <= corr_found;
      uncorr_hit_reg <= uncorr_found;
      fatal_hit_reg  <= fatal_found;
    end
  end

  assign evt_corr_hit   = corr_hit_reg;
  assign evt_uncorr_hit = uncorr_hit_reg;
  assign evt_fatal_hit  = fatal_hit_reg;

endmodule
