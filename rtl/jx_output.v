// ============================================================================
// jx_output.v : delivery crossbar leg, resequencer and output buffer
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_output #(
    parameter integer TIMER_W = 16
) (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Configuration
    input wire [TIMER_W-1:0] cfg_loss_timeout,

    // Match for this output, held for the delivery cycle
    input wire                  in_valid,
    input wire [`JX_PORT_W-1:0] in_src,
    input wire                  in_class,

    // Delivery buses of every middle buffer
    input wire [           `JX_NUM_PORTS-1:0] mb_dl_valid,
    input wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] mb_dl_input,
    // The match gives the class, the bus copy only feeds the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           `JX_NUM_PORTS-1:0] mb_dl_class,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `JX_NUM_PORTS*`JX_SEQ_W-1:0] mb_dl_seq,
    input wire [           `JX_NUM_PORTS-1:0] mb_dl_anon,
    input wire [           `JX_NUM_PORTS-1:0] mb_dl_word_valid,
    input wire [`JX_NUM_PORTS*`JX_WORD_W-1:0] mb_dl_word,
    input wire [           `JX_NUM_PORTS-1:0] mb_dl_word_kill,

    // Expected-number broadcast
    output wire                  bc_valid,
    output wire [`JX_PORT_W-1:0] bc_input,
    output wire                  bc_class,
    output wire [ `JX_SEQ_W-1:0] bc_expected,

    // Copies written into the middle buffers for this output, bit per buffer
    input wire [`JX_NUM_PORTS-1:0] mb_cp_valid,
    input wire [`JX_NUM_PORTS-1:0] mb_cp_class,

    // Head reports and the write order of the heads, per middle buffer
    input wire [                `JX_NUM_PORTS-1:0] head_ahead,
    input wire [                `JX_NUM_PORTS-1:0] head_known,
    input wire [    `JX_NUM_PORTS*`JX_STAMP_W-1:0] head_stamp,
    input wire [`JX_NUM_PORTS*`JX_EPOCH_AGE_W-1:0] head_age,

    // Class counts and epoch ticks for the middle buffers, bit per class
    output wire [2*`JX_STAMP_W-1:0] order_count,
    output wire [              1:0] order_tick,

    // Credit return to the matcher
    output wire cr_valid,
    output wire cr_class,

    // Egress read port
    output wire [           1:0] eg_avail,
    input  wire                  eg_req,
    input  wire                  eg_req_class,
    output wire                  eg_word_valid,
    output wire [`JX_DATA_W-1:0] eg_word,
    output wire                  eg_word_bad,

    // Error injection and events
    // The output buffer has no descriptor array, so arm 1 is never raised
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`JX_INJ_OB_ARRAYS-1:0] inj_arm,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`JX_INJ_PATTERN_W-1:0] inj_pattern,
    output wire                         evt_kill,
    output wire                         evt_loss,
    output wire                         evt_late,
    output wire                         evt_ecc_corr,
    output wire                         evt_ecc_uncorr,
    output wire                         evt_fatal,
    output wire                         evt_list_broken
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer PAT_W = `JX_INJ_PATTERN_W;
  localparam integer ARRAYS = `JX_INJ_OB_ARRAYS;
  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer SW = `JX_SEQ_W;
  localparam integer WW = `JX_WORD_W;
  localparam integer CELLS = `JX_CELLS;
  localparam integer CW = `JX_CELL_W;
  localparam integer NW = `JX_CELL_CNT_W;
  localparam integer PAIRS = 2 * P;
  localparam integer PAIR_W = PW + 1;
  localparam [`JX_PHASE_W-1:0] PHASE_DESC = 3'd1;
  localparam [`JX_PHASE_W-1:0] PHASE_SORT = 3'd4;
  localparam [`JX_PHASE_W-1:0] PHASE_FILE = 3'd5;
  localparam [`JX_PHASE_W-1:0] PHASE_READ_LAST = 3'd3;
  localparam [`JX_PHASE_W-1:0] PHASE_WRITE_FIRST = 3'd2;
  localparam [`JX_PHASE_W-1:0] PHASE_SELECT_FIRST = PHASE_WRITE_FIRST - 1'b1;
  localparam integer BANKS = `JX_WORDS;
  localparam integer BANK_W = `JX_WORD_IDX_W;
  localparam integer BANK_LAST_INT = BANKS - 1;
  localparam [BANK_W-1:0] BANK_LAST = BANK_LAST_INT[BANK_W-1:0];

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

  // ==========================================================================
  // Delivery leg
  // ==========================================================================
  wire              dl_valid_sel = mb_dl_valid[in_src];
  wire [    PW-1:0] dl_input_sel = mb_dl_input[in_src*PW+:PW];
  wire [    SW-1:0] dl_seq_sel = mb_dl_seq[in_src*SW+:SW];
  wire              dl_anon_sel = mb_dl_anon[in_src];
  wire              dl_word_valid_sel = mb_dl_word_valid[in_src];
  wire [    WW-1:0] dl_word_sel = mb_dl_word[in_src*WW+:WW];
  wire              dl_kill_sel = mb_dl_word_kill[in_src];

  reg  [    CW-1:0] slot_cur_reg;
  reg  [    PW-1:0] desc_input_reg;
  reg  [    SW-1:0] desc_seq_reg;
  reg               desc_anon_reg;
  reg               kill_reg;
  reg  [ARRAYS-1:0] inj_armed_reg;

  wire              alloc = sc_start && in_valid;
  wire              alloc_ready;
  wire [    CW-1:0] alloc_slot;

  // Words of the copy arrive in phases 2 to 5. The kill of word 3 comes in
  // the filing phase, so the filing takes it straight from the bus.
  wire word_in = in_valid && dl_word_valid_sel;
  wire word_kill = word_in && dl_kill_sel;
  wire copy_kill = kill_reg || word_kill;

  // Kill and descriptor capture
  always @(posedge clk) begin
    if (rst) begin
      kill_reg      <= 1'b0;
      desc_anon_reg <= 1'b0;
    end else begin
      if (sc_start) kill_reg <= 1'b0;
      else if (word_kill) kill_reg <= 1'b1;
      // A missing descriptor is filed like an anonymous token
      if (in_valid && sc_phase == PHASE_DESC) desc_anon_reg <= dl_anon_sel || !dl_valid_sel;
    end
  end

  always @(posedge clk) begin
    if (alloc) slot_cur_reg <= alloc_slot;
    if (in_valid && sc_phase == PHASE_DESC) begin
      desc_input_reg <= dl_input_sel;
      desc_seq_reg   <= dl_seq_sel;
    end
  end

  // ==========================================================================
  // Output buffer banks
  // ==========================================================================
  // Bank b is written in phase b+2 and read in phase b, so a bank never sees
  // two accesses in one cycle.
  reg [CW-1:0] rd_slot_reg;
  reg rd_class_reg;
  reg rd_active_reg;
  reg rd_pipe_valid_reg;
  reg [BANK_W-1:0] rd_pipe_bank_reg;
  wire [BANKS-1:0] bank_wr;
  wire [BANKS-1:0] bank_rd;
  wire [WW-1:0] bank_rdata[0:BANKS-1];
  wire [WW-1:0] inj_mask = inj_armed_reg[`JX_INJ_DATA] ? {{(WW - PAT_W) {1'b0}}, inj_pattern} : {WW{1'b0}};
  wire [WW-1:0] bank_wdata = dl_word_sel ^ inj_mask;

  // The address select of a bank is decoded from the phase one cycle ahead,
  // to keep the delivery bus and its multiplexer off the macro addresses.
  // Phases 1 to 4 always follow their predecessor, so the select is exact.
  reg [BANKS-1:0] bank_wr_slot_reg;

  always @(posedge clk) begin : bank_phase
    integer b;
    if (rst) begin
      bank_wr_slot_reg <= {BANKS{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1) bank_wr_slot_reg[b] <= (sc_phase == b[`JX_PHASE_W-1:0] + PHASE_SELECT_FIRST);
    end
  end

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      assign bank_wr[gb] = word_in && (sc_phase == gb + PHASE_WRITE_FIRST);
      assign bank_rd[gb] = rd_active_reg && (sc_phase == gb);

      jx_sp_ram #(
          .DEPTH(CELLS),
          .WIDTH(WW)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_wr[gb] || bank_rd[gb]),
          .we   (bank_wr[gb]),
          .addr (bank_wr_slot_reg[gb] ? slot_cur_reg : rd_slot_reg),
          .wdata(bank_wdata),
          .rdata(bank_rdata[gb])
      );
    end
  endgenerate

  // Injection arms, each used up by the next write of its array
  wire              link_write;
  wire              free_valid;
  wire [ARRAYS-1:0] inj_write;

  assign inj_write[`JX_INJ_DATA] = |bank_wr;
  assign inj_write[`JX_INJ_DESC] = 1'b0;
  assign inj_write[`JX_INJ_LINK] = link_write;
  assign inj_write[`JX_INJ_FREE] = free_valid;

  localparam [ARRAYS-1:0] ARMS_KEPT = ~({{(ARRAYS - 1) {1'b0}}, 1'b1} << `JX_INJ_DESC);

  // The next values of registers that clear their own bits are kept as nets
  // of their own, so that synthesis applies the reset after them and a
  // netlist simulation from X sees the reset.
  (* keep *)
  wire [ARRAYS-1:0] inj_armed_next = (inj_arm | (inj_armed_reg & ~inj_write)) & ARMS_KEPT;

  always @(posedge clk) begin
    if (rst) inj_armed_reg <= {ARRAYS{1'b0}};
    else inj_armed_reg <= inj_armed_next;
  end

  // Read data
  wire [WW-1:0] rd_codeword = bank_rdata[rd_pipe_bank_reg];
  // Check bits of the corrected word are not forwarded
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WW-1:0] rd_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire          rd_corr;
  wire          rd_uncorr;

  jx_word_dec u_dec (
      .word_in   (rd_codeword),
      .word_out  (rd_fixed),
      .err_corr  (rd_corr),
      .err_uncorr(rd_uncorr)
  );

  // Corrected word out
  // The decode after the late macro clock takes most of a cycle, so the word
  // and its check results are registered before they leave.
  reg                  eg_valid_reg;
  reg                  eg_bad_reg;
  reg                  eg_corr_reg;
  reg [`JX_DATA_W-1:0] eg_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      eg_valid_reg <= 1'b0;
      eg_bad_reg   <= 1'b0;
    end else begin
      eg_valid_reg <= rd_pipe_valid_reg;
      eg_bad_reg   <= rd_pipe_valid_reg && rd_uncorr;
    end
  end

  always @(posedge clk) begin
    eg_word_reg <= rd_fixed[`JX_DATA_W-1:0];
    eg_corr_reg <= rd_corr;
  end

  assign eg_word_valid = eg_valid_reg;
  assign eg_word       = eg_word_reg;
  assign eg_word_bad   = eg_bad_reg;

  wire              read_free = rd_pipe_valid_reg && (rd_pipe_bank_reg == BANK_LAST);

  // ==========================================================================
  // Sorting of an arrival
  // ==========================================================================
  reg  [    SW-1:0] expected_reg                                                [0:PAIRS-1];
  wire [PAIR_W-1:0] arr_pair = {in_class, desc_input_reg};
  wire [    SW-1:0] arr_diff = desc_seq_reg - expected_reg[arr_pair];
  reg               sort_inorder_reg;
  reg               sort_late_reg;

  always @(posedge clk) begin
    if (sc_phase == PHASE_SORT) begin
      sort_inorder_reg <= (arr_diff == {SW{1'b0}});
      sort_late_reg    <= arr_diff[SW-1];
    end
  end

  // Filing at the end of the delivery cycle
  wire file = in_valid && (sc_phase == PHASE_FILE);
  wire file_anon = file && desc_anon_reg;
  wire file_late = file && !desc_anon_reg && sort_late_reg;
  wire file_inorder = file && !desc_anon_reg && !sort_late_reg && sort_inorder_reg;
  wire file_ahead = file && !desc_anon_reg && !sort_late_reg && !sort_inorder_reg;
  // An early kill token keeps its slot until it is reached. Tags then never
  // outnumber slots, so tag t belongs to slot t and the array cannot overflow.
  wire file_hold = file_ahead;
  wire file_free = file_anon || file_late || (file_inorder && copy_kill);
  wire file_lost = file_anon || file_late;
  wire file_append = file_inorder && !copy_kill;

  // ==========================================================================
  // Held-tag array and chain release
  // ==========================================================================
  reg [CELLS-1:0] tag_valid_reg;
  reg [PAIR_W-1:0] tag_pair_reg[0:CELLS-1];
  reg [SW-1:0] tag_seq_reg[0:CELLS-1];
  reg [CELLS-1:0] tag_token_reg;
  reg [NW-1:0] held_count_reg[0:PAIRS-1];
  reg [PAIRS-1:0] pend_reg;

  reg s1_valid_reg;
  reg [PAIR_W-1:0] s1_pair_reg;
  reg [SW-1:0] s1_seq_reg;
  reg s2_valid_reg;
  reg [PAIR_W-1:0] s2_pair_reg;
  reg [SW-1:0] s2_seq_reg;
  reg [CELLS-1:0] s2_hit_reg;

  // The engine holds while an arrival is sorted and filed, so expected
  // numbers and the class queues see one writer at a time. A token release
  // also waits for a cycle without an egress slot return.
  reg release_token;
  wire s2_hit_any = |s2_hit_reg;
  wire stall = (in_valid && (sc_phase == PHASE_SORT || sc_phase == PHASE_FILE)) ||
      (s2_valid_reg && s2_hit_any && release_token && read_free);
  wire release_fire = !stall && s2_valid_reg && s2_hit_any;
  wire release_miss = !stall && s2_valid_reg && !s2_hit_any;

  reg [CELLS-1:0] s1_hit;
  reg [CW-1:0] release_slot;
  integer ti;
  always @(*) begin
    release_slot  = {CW{1'b0}};
    release_token = 1'b0;
    for (ti = 0; ti < CELLS; ti = ti + 1) begin
      s1_hit[ti] = tag_valid_reg[ti] && (tag_pair_reg[ti] == s1_pair_reg) && (tag_seq_reg[ti] == s1_seq_reg);
      if (s2_hit_reg[ti]) begin
        release_slot  = release_slot | ti[CW-1:0];
        release_token = release_token | tag_token_reg[ti];
      end
    end
  end

  // Lowest set bit of both halves by prefix OR. A bit of the high half
  // names the pair of its position less PAIRS, a power of two.
  function automatic [PAIR_W-1:0] pend_lowest;
    input [2*PAIRS-1:0] bits;
    integer n;
    reg [2*PAIRS-1:0] below;
    begin
      below = bits << 1;
      for (n = 1; n < 2 * PAIRS; n = n * 2) below = below | (below << n);
      below = bits & ~below;
      pend_lowest = {PAIR_W{1'b0}};
      for (n = 0; n < 2 * PAIRS; n = n + 1) pend_lowest = pend_lowest | ({PAIR_W{below[n]}} & n[PAIR_W-1:0]);
    end
  endfunction

  // Pending pair pick, rotating from the pair after the last issue
  // The pairs at or above the pointer sit in the low half and all pairs in
  // the high half, so one lowest-bit search wraps around the pointer.
  reg [PAIR_W-1:0] pend_ptr_reg;
  wire [PAIRS-1:0] pend_upper = pend_reg & ({PAIRS{1'b1}} << pend_ptr_reg);
  wire [PAIR_W-1:0] pend_idx = pend_lowest({pend_reg, pend_upper});

  wire issue = !stall && !s1_valid_reg && !s2_valid_reg && (|pend_reg);
  wire release_append = release_fire && !release_token;
  wire token_free = release_fire && release_token;

  always @(posedge clk) begin
    if (rst) pend_ptr_reg <= {PAIR_W{1'b0}};
    else if (issue) pend_ptr_reg <= pend_idx + 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
    end else if (!stall) begin
      if (release_miss) begin
        s1_valid_reg <= 1'b0;
        s2_valid_reg <= 1'b0;
      end else begin
        s2_valid_reg <= s1_valid_reg;
        if (issue) s1_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_pair_reg <= {PAIR_W{1'b0}};
      s1_seq_reg  <= {SW{1'b0}};
      s2_pair_reg <= {PAIR_W{1'b0}};
      s2_seq_reg  <= {SW{1'b0}};
      s2_hit_reg  <= {CELLS{1'b0}};
    end else if (!stall) begin
      s2_pair_reg <= s1_pair_reg;
      s2_seq_reg  <= s1_seq_reg;
      s2_hit_reg  <= s1_hit;
      if (issue) begin
        s1_pair_reg <= pend_idx;
        s1_seq_reg  <= expected_reg[pend_idx];
      end else begin
        s1_seq_reg <= s1_seq_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Loss timers and drains
  // ==========================================================================
  reg     [ PAIRS-1:0] step_in;
  reg     [ PAIRS-1:0] held_any;
  wire    [ PAIRS-1:0] fire_hot;
  wire                 fire_any;
  wire                 skip_hold = in_valid && (sc_phase == PHASE_SORT || sc_phase == PHASE_FILE);
  reg                  bc_valid_reg;
  reg     [PAIR_W-1:0] bc_pair_reg;
  reg     [PAIR_W-1:0] bc_out_pair_reg;
  reg                  bc_prev_valid_reg;
  reg     [PAIR_W-1:0] bc_prev_pair_reg;

  integer              li;
  always @(*) begin
    for (li = 0; li < PAIRS; li = li + 1) begin
      step_in[li] = (release_fire && s2_pair_reg == li[PAIR_W-1:0]) ||
          (file_inorder && arr_pair == li[PAIR_W-1:0]);
      held_any[li] = (held_count_reg[li] != {NW{1'b0}});
    end
  end

  jx_output_loss #(
      .TIMER_W(TIMER_W)
  ) u_loss (
      .clk             (clk),
      .rst             (rst),
      .sc_start        (sc_start),
      .cfg_loss_timeout(cfg_loss_timeout),
      .in_valid        (in_valid),
      .in_src          (in_src),
      .in_class        (in_class),
      .file            (file),
      .skip_hold       (skip_hold),
      .mb_cp_valid     (mb_cp_valid),
      .mb_cp_class     (mb_cp_class),
      .bc_issue_pair   (bc_pair_reg),
      .bc_out_pair     (bc_out_pair_reg),
      .bc_answer_valid (bc_prev_valid_reg),
      .bc_answer_pair  (bc_prev_pair_reg),
      .head_ahead      (head_ahead),
      .head_known      (head_known),
      .head_stamp      (head_stamp),
      .head_age        (head_age),
      .step_in         (step_in),
      .held_any        (held_any),
      .pend            (pend_reg),
      .s1_valid        (s1_valid_reg),
      .s1_pair         (s1_pair_reg),
      .s2_valid        (s2_valid_reg),
      .s2_pair         (s2_pair_reg),
      .lost_add        (file_lost),
      .lost_pair       (arr_pair),
      .order_count     (order_count),
      .order_tick      (order_tick),
      .fire_hot        (fire_hot),
      .fire_any        (fire_any)
  );

  // ==========================================================================
  // Resequencer state
  // ==========================================================================
  (* keep *)
  reg [CELLS-1:0] tag_valid_next;

  always @(*) begin
    tag_valid_next = tag_valid_reg & ~(release_fire ? s2_hit_reg : {CELLS{1'b0}});
    if (file_hold) tag_valid_next[slot_cur_reg] = 1'b1;
  end

  integer ei;
  always @(posedge clk) begin
    if (rst) begin
      for (ei = 0; ei < PAIRS; ei = ei + 1) begin
        expected_reg[ei]   <= {SW{1'b0}};
        held_count_reg[ei] <= {NW{1'b0}};
      end
      pend_reg      <= {PAIRS{1'b0}};
      tag_valid_reg <= {CELLS{1'b0}};
    end else begin
      // Expected numbers
      if (file_inorder) expected_reg[arr_pair] <= desc_seq_reg + 1'b1;
      if (release_fire) expected_reg[s2_pair_reg] <= s2_seq_reg + 1'b1;

      // Pending searches
      if (issue) pend_reg[pend_idx] <= 1'b0;
      if (file_inorder || file_hold) pend_reg[arr_pair] <= 1'b1;

      // Tags
      tag_valid_reg <= tag_valid_next;
      if (file_hold) held_count_reg[arr_pair] <= held_count_reg[arr_pair] + 1'b1;
      if (release_fire) held_count_reg[s2_pair_reg] <= held_count_reg[s2_pair_reg] - 1'b1;

      // Loss skip
      for (ei = 0; ei < PAIRS; ei = ei + 1) begin
        if (fire_hot[ei]) begin
          expected_reg[ei] <= expected_reg[ei] + 1'b1;
          pend_reg[ei]     <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (file_hold) begin
      tag_pair_reg[slot_cur_reg]  <= arr_pair;
      tag_seq_reg[slot_cur_reg]   <= desc_seq_reg;
      tag_token_reg[slot_cur_reg] <= copy_kill;
    end
  end

  // Head reports answer the broadcast of the previous cycle
  reg [SW-1:0] bc_out_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      bc_valid_reg      <= 1'b0;
      bc_pair_reg       <= {PAIR_W{1'b0}};
      bc_prev_valid_reg <= 1'b0;
      bc_out_pair_reg   <= {PAIR_W{1'b0}};
      bc_out_seq_reg    <= {SW{1'b0}};
      bc_prev_pair_reg  <= {PAIR_W{1'b0}};
    end else begin
      bc_valid_reg      <= 1'b1;
      bc_pair_reg       <= bc_pair_reg + 1'b1;
      bc_prev_valid_reg <= bc_valid_reg;
      bc_out_pair_reg  <= bc_pair_reg;
      bc_out_seq_reg   <= expected_reg[bc_pair_reg];
      bc_prev_pair_reg <= bc_out_pair_reg;
    end
  end

  assign bc_valid    = bc_valid_reg;
  assign bc_input    = bc_out_pair_reg[PW-1:0];
  assign bc_class    = bc_out_pair_reg[PAIR_W-1];
  assign bc_expected = bc_out_seq_reg;

  // ==========================================================================
  // Class queues and free list
  // ==========================================================================
  wire          app_en = file_append || release_append;
  wire [CW-1:0] app_slot = file_append ? slot_cur_reg : release_slot;
  wire          app_class = file_append ? in_class : s2_pair_reg[PAIR_W-1];
  wire          pop_en;
  wire [CW-1:0] pop_slot;
  wire [CW-1:0] free_slot = file_free ? slot_cur_reg : (token_free ? release_slot : rd_slot_reg);
  wire          list_corr;
  wire          list_uncorr;

  assign free_valid = file_free || read_free || token_free;

  jx_output_list u_list (
      .clk           (clk),
      .rst           (rst),
      .sc_phase      (sc_phase),
      .alloc         (alloc),
      .alloc_ready   (alloc_ready),
      .alloc_slot    (alloc_slot),
      .free_valid    (free_valid),
      .free_slot     (free_slot),
      .app_valid     (app_en),
      .app_class     (app_class),
      .app_slot      (app_slot),
      .eg_req        (eg_req),
      .eg_req_class  (eg_req_class),
      .pop_valid     (pop_en),
      .pop_slot      (pop_slot),
      .queue_avail   (eg_avail),
      .inj_link_armed(inj_armed_reg[`JX_INJ_LINK]),
      .inj_free_armed(inj_armed_reg[`JX_INJ_FREE]),
      .inj_pattern   (inj_pattern),
      .link_write    (link_write),
      .ecc_corr      (list_corr),
      .ecc_uncorr    (list_uncorr)
  );

  // ==========================================================================
  // Egress reads and slot returns
  // ==========================================================================
  reg cr_valid_reg;
  reg cr_class_reg;
  reg evt_kill_reg;
  reg evt_loss_reg;
  reg evt_late_reg;
  reg evt_corr_reg;
  reg evt_uncorr_reg;
  reg evt_fatal_reg;
  reg evt_broken_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_active_reg     <= 1'b0;
      rd_pipe_valid_reg <= 1'b0;
      rd_pipe_bank_reg  <= {BANK_W{1'b0}};
    end else begin
      if (pop_en) rd_active_reg <= 1'b1;
      else if (rd_active_reg && sc_phase == PHASE_READ_LAST) rd_active_reg <= 1'b0;
      rd_pipe_valid_reg <= |bank_rd;
      rd_pipe_bank_reg  <= sc_phase[BANK_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (pop_en) begin
      rd_slot_reg  <= pop_slot;
      rd_class_reg <= eg_req_class;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cr_valid_reg <= 1'b0;
      cr_class_reg <= 1'b0;
      evt_kill_reg <= 1'b0;
      evt_loss_reg <= 1'b0;
      evt_late_reg <= 1'b0;
    end else begin
      // Filing, reads and token releases never free in the same cycle
      cr_valid_reg <= free_valid;
      if (file_free) cr_class_reg <= in_class;
      else if (token_free) cr_class_reg <= s2_pair_reg[PAIR_W-1];
      else cr_class_reg <= rd_class_reg;

      evt_kill_reg <= file && copy_kill && !desc_anon_reg;
      evt_loss_reg <= fire_any;
      evt_late_reg <= file_late;
    end
  end

  // ==========================================================================
  // ECC events
  // ==========================================================================
  // The word check results are registered with the corrected word, which
  // keeps the bank multiplexer and decoder off the event flops. The list
  // checks take the same extra cycle, so the events keep their order and
  // every check still has a cycle of its own.
  //
  // An entry error and a broken list can be found in the same cycle, in
  // phase 0 or 5. The broken list is then a second error, so it has an event
  // of its own beside the shared fatal event.
  reg list_corr_reg;
  reg list_uncorr_reg;
  reg list_broken_reg;

  always @(posedge clk) begin
    if (rst) begin
      list_corr_reg   <= 1'b0;
      list_uncorr_reg <= 1'b0;
      list_broken_reg <= 1'b0;
      evt_corr_reg    <= 1'b0;
      evt_uncorr_reg  <= 1'b0;
      evt_fatal_reg   <= 1'b0;
      evt_broken_reg  <= 1'b0;
    end else begin
      list_corr_reg   <= list_corr;
      list_uncorr_reg <= list_uncorr;
      list_broken_reg <= (alloc && !alloc_ready) || (eg_req && !pop_en);

      evt_corr_reg    <= (eg_valid_reg && eg_corr_reg) || list_corr_reg;
      evt_uncorr_reg  <= eg_bad_reg || list_uncorr_reg;
      evt_fatal_reg   <= list_broken_reg || list_uncorr_reg;
      evt_broken_reg  <= list_broken_reg;
    end
  end

  assign cr_valid        = cr_valid_reg;
  assign cr_class        = cr_class_reg;
  assign evt_kill        = evt_kill_reg;
  assign evt_loss        = evt_loss_reg;
  assign evt_late        = evt_late_reg;
  assign evt_ecc_corr    = evt_corr_reg;
  assign evt_ecc_uncorr  = evt_uncorr_reg;
  assign evt_fatal       = evt_fatal_reg;
  assign evt_list_broken = evt_broken_reg;

endmodule
