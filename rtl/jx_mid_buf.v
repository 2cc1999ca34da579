// ============================================================================
// jx_mid_buf.v : middle buffer with 32 virtual output queues
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_mid_buf (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Copy in
    input wire                  cp_valid,
    input wire [`JX_PORT_W-1:0] cp_output,
    input wire                  cp_class,
    input wire [`JX_PORT_W-1:0] cp_input,
    input wire [ `JX_SEQ_W-1:0] cp_seq,
    input wire                  cp_word_valid,
    input wire [`JX_WORD_W-1:0] cp_word,
    input wire                  cp_word_poison,

    // Grant, held for the delivery cycle
    input wire                  gnt_valid,
    input wire [`JX_PORT_W-1:0] gnt_output,
    input wire                  gnt_class,

    // Delivery out
    output wire                  dl_valid,
    output wire [`JX_PORT_W-1:0] dl_input,
    output wire                  dl_class,
    output wire [ `JX_SEQ_W-1:0] dl_seq,
    output wire                  dl_anon,
    output wire                  dl_word_valid,
    output wire [`JX_WORD_W-1:0] dl_word,
    output wire                  dl_word_kill,

    // Expected-number broadcasts, one per output
    input wire [           `JX_NUM_PORTS-1:0] bc_valid,
    input wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] bc_input,
    input wire [           `JX_NUM_PORTS-1:0] bc_class,
    input wire [ `JX_NUM_PORTS*`JX_SEQ_W-1:0] bc_expected,

    // Head flags, bit class * NUM_PORTS + output
    output wire [               `JX_NUM_QUEUES-1:0] reserve_ok,
    output wire [               `JX_NUM_QUEUES-1:0] head_aged,
    output wire [               `JX_NUM_QUEUES-1:0] head_hold,
    output wire [                `JX_NUM_PORTS-1:0] head_ahead,
    output wire [                `JX_NUM_PORTS-1:0] head_known,
    output wire [    `JX_NUM_PORTS*`JX_STAMP_W-1:0] head_stamp,
    output wire [`JX_NUM_PORTS*`JX_EPOCH_AGE_W-1:0] head_age,
    output wire [               `JX_CELL_CNT_W-1:0] occupancy,

    // Class counts and epoch ticks of the outputs, index class * NUM_PORTS + output
    input wire [`JX_NUM_QUEUES*`JX_STAMP_W-1:0] order_count,
    input wire [            `JX_NUM_QUEUES-1:0] order_tick,

    // Error injection and events
    input  wire [   `JX_INJ_MB_ARRAYS-1:0] inj_arm,
    input  wire [   `JX_INJ_PATTERN_W-1:0] inj_pattern,
    output wire [  `JX_MB_CORR_CHECKS-1:0] evt_corr_hit,
    output wire [`JX_MB_UNCORR_CHECKS-1:0] evt_uncorr_hit,
    output wire                            evt_fatal
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam integer NP = `JX_NUM_PORTS;
  localparam integer ARRAYS = `JX_INJ_MB_ARRAYS;
  localparam integer PAT_W = `JX_INJ_PATTERN_W;
  localparam integer PW = `JX_PORT_W;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer SW = `JX_SEQ_W;
  localparam integer STW = `JX_STAMP_W;
  localparam integer AW = `JX_EPOCH_AGE_W;
  localparam integer WW = `JX_WORD_W;
  localparam integer CELLS = `JX_CELLS;
  localparam integer CW = `JX_CELL_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer BANKS = `JX_WORDS;
  localparam integer BANK_W = `JX_WORD_IDX_W;
  localparam integer CORR_CHECKS = `JX_MB_CORR_CHECKS;
  localparam integer UNCORR_CHECKS = `JX_MB_UNCORR_CHECKS;

  // Descriptor {stamp, poisoned, input, seq}
  localparam integer DESC_INPUT = SW;
  localparam integer DESC_POISON = SW + PW;
  localparam integer DESC_STAMP = SW + PW + 1;
  localparam integer DESC_W = STW + 1 + PW + SW;
  localparam integer DESC_CHECK_W = `JX_SECDED_CHECK_W(DESC_W);
  localparam integer DESC_CODE_W = DESC_W + DESC_CHECK_W;
  localparam integer LINK_CHECK_W = `JX_SECDED_CHECK_W(CW);
  localparam integer LINK_CODE_W = CW + LINK_CHECK_W;

  // Second copy of the input number, kept apart from the descriptor
  localparam integer INPUT_CHECK_W = `JX_SECDED_CHECK_W(PW);
  localparam integer INPUT_CODE_W = PW + INPUT_CHECK_W;

  // Descriptor RAM word {input copy, descriptor}, two codes side by side
  localparam integer ENTRY_W = DESC_CODE_W + INPUT_CODE_W;

  localparam [`JX_PHASE_W-1:0] PHASE_1 = 3'd1;
  localparam [`JX_PHASE_W-1:0] PHASE_2 = 3'd2;
  localparam [`JX_PHASE_W-1:0] PHASE_3 = 3'd3;
  localparam [`JX_PHASE_W-1:0] PHASE_4 = 3'd4;
  localparam [`JX_PHASE_W-1:0] PHASE_5 = 3'd5;

  localparam [CNT_W-1:0] CELLS_ALL = CELLS[CNT_W-1:0];
  localparam [AW-1:0] AGED_AGE = `JX_AGED_AGE;
  localparam [AW-1:0] HOLD_AGE = `JX_HOLD_AGE;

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

  // Saturating step of an epoch age
  function automatic [AW-1:0] age_step;
    input [AW-1:0] age;
    begin
      age_step = (&age) ? age : age + 1'b1;
    end
  endfunction

  // ==========================================================================
  // Epoch ticks
  // ==========================================================================
  // A tick leaves its output in phase 2 and is applied here in phase 3, in
  // the same cycle as in the outputs. It is registered first, because it
  // fans out to every age of its VOQ.
  reg [NQ-1:0] age_tick_reg;

  always @(posedge clk) begin
    if (rst) age_tick_reg <= {NQ{1'b0}};
    else age_tick_reg <= order_tick;
  end

  // ==========================================================================
  // Phase decode
  // ==========================================================================
  wire                    phase_0 = sc_start;
  wire                    phase_1 = (sc_phase == PHASE_1);
  wire                    phase_2 = (sc_phase == PHASE_2);
  wire                    phase_3 = (sc_phase == PHASE_3);
  wire                    phase_4 = (sc_phase == PHASE_4);
  wire                    phase_5 = (sc_phase == PHASE_5);

  // Bank written and read in this phase
  wire                    wr_phase = (sc_phase >= PHASE_2) && (sc_phase <= PHASE_5);
  wire [      BANK_W-1:0] wr_bank = sc_phase[BANK_W-1:0] - PHASE_2[BANK_W-1:0];
  wire                    rd_phase = (sc_phase <= PHASE_3);
  wire [      BANK_W-1:0] rd_bank = sc_phase[BANK_W-1:0];

  // ==========================================================================
  // State
  // ==========================================================================
  // Per-VOQ list and head descriptor
  reg  [          NQ-1:0] head_valid_reg;
  reg  [          CW-1:0] head_ptr_reg                                              [0:NQ-1];
  reg  [          CW-1:0] tail_ptr_reg                                              [0:NQ-1];
  reg  [          PW-1:0] head_input_reg                                            [0:NQ-1];
  reg  [          SW-1:0] head_seq_reg                                              [0:NQ-1];
  reg  [          NQ-1:0] head_poison_reg;
  reg  [          NQ-1:0] head_bad_reg;
  reg  [          NQ-1:0] in_order_reg;
  reg  [          NQ-1:0] behind_reg;
  reg  [          NP-1:0] head_ahead_reg;
  reg  [         STW-1:0] head_stamp_reg                                            [0:NQ-1];
  reg  [          AW-1:0] head_age_reg                                              [0:NQ-1];
  reg  [          NP-1:0] head_known_reg;
  reg  [      NP*STW-1:0] head_stamp_out_reg;
  reg  [       NP*AW-1:0] head_age_out_reg;

  // List RAM words, each held from its read until the next read
  wire [     ENTRY_W-1:0] entry_rdata;
  wire [ LINK_CODE_W-1:0] link_rdata;
  wire [ LINK_CODE_W-1:0] free_rdata;

  // Free list: cells never used, then a ring of returned cells
  reg  [       CNT_W-1:0] fresh_reg;
  reg  [          CW-1:0] free_rd_ptr_reg;
  reg  [          CW-1:0] free_wr_ptr_reg;
  reg  [       CNT_W-1:0] free_count_reg;
  reg  [       CNT_W-1:0] occupancy_reg;

  // Copy side
  reg                     alloc_fresh_reg;
  reg  [          CW-1:0] alloc_fresh_cell_reg;
  reg  [          CW-1:0] alloc_cell_reg;
  reg                     poison_acc_reg;
  reg  [         STW-1:0] cp_stamp_reg;
  reg  [      ARRAYS-1:0] inj_armed_reg;
  wire [      ARRAYS-1:0] inj_write;

  // Delivery side
  reg                     rd_active_reg;
  reg  [          QW-1:0] rd_voq_reg;
  reg  [          CW-1:0] rd_cell_reg;
  reg                     rd_last_reg;
  reg  [          CW-1:0] next_cell_reg;
  reg                     dl_valid_reg;
  reg  [          PW-1:0] dl_input_reg;
  reg                     dl_class_reg;
  reg  [          SW-1:0] dl_seq_reg;
  reg                     dl_anon_reg;
  reg                     dl_poison_reg;
  reg                     dl_word_valid_reg;

  // ==========================================================================
  // Copy side
  // ==========================================================================
  wire [          QW-1:0] cp_voq = {cp_class, cp_output};
  wire                    alloc_take = phase_0 && cp_valid;
  wire                    alloc_from_fresh = (fresh_reg != CELLS_ALL);
  wire                    free_pop = alloc_take && !alloc_from_fresh;

  // Free-list entry check
  wire [          CW-1:0] alloc_fixed;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINK_CHECK_W-1:0] alloc_check_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    alloc_corr;
  wire                    alloc_uncorr;

  jx_secded_dec #(
      .DATA_W(CW)
  ) u_free_dec (
      .data_in   (free_rdata[CW-1:0]),
      .check_in  (free_rdata[LINK_CODE_W-1:CW]),
      .data_out  (alloc_fixed),
      .check_out (alloc_check_fixed),
      .err_corr  (alloc_corr),
      .err_uncorr(alloc_uncorr)
  );

  wire alloc_check = phase_1 && cp_valid && !alloc_fresh_reg;

  // Data write with error injection
  wire cell_write = wr_phase && cp_valid && cp_word_valid;
  wire [WW-1:0] inj_mask = inj_armed_reg[`JX_INJ_DATA] ?
      {{(WW - PAT_W) {1'b0}}, inj_pattern} : {WW{1'b0}};
  wire [WW-1:0] wr_word = cp_word ^ inj_mask;
  wire poison_cell = poison_acc_reg || (cp_word_valid && cp_word_poison);

  // Descriptor of the arriving copy. The class count of its VOQ has taken
  // this SC's step by phase 2.
  wire [DESC_W-1:0] cp_desc = {cp_stamp_reg, poison_cell, cp_input, cp_seq};
  wire [DESC_CHECK_W-1:0] cp_desc_check;

  jx_secded_enc #(
      .DATA_W(DESC_W)
  ) u_desc_enc (
      .data_in  (cp_desc),
      .check_out(cp_desc_check)
  );

  wire [INPUT_CHECK_W-1:0] cp_input_check;

  jx_secded_enc #(
      .DATA_W(PW)
  ) u_input_enc (
      .data_in  (cp_input),
      .check_out(cp_input_check)
  );

  wire [LINK_CHECK_W-1:0] alloc_link_check;

  jx_secded_enc #(
      .DATA_W(CW)
  ) u_link_enc (
      .data_in  (alloc_cell_reg),
      .check_out(alloc_link_check)
  );

  wire link_in = phase_5 && cp_valid;

  // ==========================================================================
  // Delivery side
  // ==========================================================================
  wire [QW-1:0] gnt_voq = {gnt_class, gnt_output};
  wire read_start = phase_0 && gnt_valid;
  wire [CW-1:0] gnt_head = head_ptr_reg[gnt_voq];
  wire [CW-1:0] rd_addr = phase_0 ? gnt_head : rd_cell_reg;
  wire cell_read = rd_phase && (read_start || rd_active_reg);

  // Next-pointer check
  wire [CW-1:0] link_fixed;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINK_CHECK_W-1:0] link_check_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire link_corr;
  wire link_uncorr;

  jx_secded_dec #(
      .DATA_W(CW)
  ) u_link_dec (
      .data_in   (link_rdata[CW-1:0]),
      .check_in  (link_rdata[LINK_CODE_W-1:CW]),
      .data_out  (link_fixed),
      .check_out (link_check_fixed),
      .err_corr  (link_corr),
      .err_uncorr(link_uncorr)
  );

  wire link_check = phase_2 && rd_active_reg && !rd_last_reg;

  // Descriptor of the next head
  wire [DESC_W-1:0] desc_fixed;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DESC_CHECK_W-1:0] desc_check_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire desc_corr;
  wire desc_uncorr;

  jx_secded_dec #(
      .DATA_W(DESC_W)
  ) u_desc_dec (
      .data_in   (entry_rdata[DESC_W-1:0]),
      .check_in  (entry_rdata[DESC_CODE_W-1:DESC_W]),
      .data_out  (desc_fixed),
      .check_out (desc_check_fixed),
      .err_corr  (desc_corr),
      .err_uncorr(desc_uncorr)
  );

  // Input number of the next head, used when its descriptor is lost
  wire [PW-1:0] input_fixed;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INPUT_CHECK_W-1:0] input_check_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire input_corr;
  wire input_uncorr;

  jx_secded_dec #(
      .DATA_W(PW)
  ) u_input_dec (
      .data_in   (entry_rdata[DESC_CODE_W+:PW]),
      .check_in  (entry_rdata[ENTRY_W-1:DESC_CODE_W+PW]),
      .data_out  (input_fixed),
      .check_out (input_check_fixed),
      .err_corr  (input_corr),
      .err_uncorr(input_uncorr)
  );

  wire unlink = phase_4 && rd_active_reg;
  wire desc_check = unlink && !rd_last_reg;
  wire input_lost = desc_check && desc_uncorr && input_uncorr;

  // Input of the next head: descriptor first, then its second copy
  wire [PW-1:0] next_input = !desc_uncorr ? desc_fixed[DESC_INPUT+:PW] : input_uncorr ? {PW{1'b0}} : input_fixed;

  wire [LINK_CHECK_W-1:0] free_check;

  jx_secded_enc #(
      .DATA_W(CW)
  ) u_free_enc (
      .data_in  (rd_cell_reg),
      .check_out(free_check)
  );

  // ==========================================================================
  // Cell store
  // ==========================================================================
  wire [WW-1:0] bank_rdata[0:BANKS-1];
  wire [BANKS-1:0] bank_wr_sel;
  wire [BANKS-1:0] bank_rd_sel;

  // Bank phases from registers. The address select of a bank is decoded one
  // cycle ahead, and the bank of the word out is the one read in the
  // previous cycle, to keep sc_phase off the macro address and word paths.
  // Phases 1 to 5 always follow their predecessor, so both are exact.
  reg [BANKS-1:0] bank_wr_slot_reg;
  reg [BANK_W-1:0] out_bank_reg;

  always @(posedge clk) begin : bank_phase
    integer b;
    if (rst) begin
      bank_wr_slot_reg <= {BANKS{1'b0}};
      out_bank_reg     <= {BANK_W{1'b0}};
    end else begin
      for (b = 0; b < BANKS; b = b + 1)
      bank_wr_slot_reg[b] <= (sc_phase == b[`JX_PHASE_W-1:0] + PHASE_1);
      out_bank_reg <= rd_bank;
    end
  end

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      assign bank_wr_sel[gb] = cell_write && (wr_bank == gb);
      assign bank_rd_sel[gb] = cell_read && (rd_bank == gb);

      jx_sp_ram #(
          .DEPTH(CELLS),
          .WIDTH(WW)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_wr_sel[gb] || bank_rd_sel[gb]),
          .we   (bank_wr_sel[gb]),
          .addr (bank_wr_slot_reg[gb] ? alloc_cell_reg : rd_addr),
          .wdata(wr_word),
          .rdata(bank_rdata[gb])
      );
    end
  endgenerate

  // Word read in the previous phase. The phase is taken from a register,
  // because phases 0 to 3 are always followed by the next one.
  reg out_phase_reg;

  always @(posedge clk) begin
    if (rst) out_phase_reg <= 1'b0;
    else out_phase_reg <= rd_phase;
  end

  wire          word_read_valid = out_phase_reg && dl_word_valid_reg;
  wire          word_own = word_read_valid && !(dl_poison_reg && !dl_anon_reg);
  wire [WW-1:0] word_fixed;
  wire          word_corr;
  wire          word_uncorr;

  jx_word_dec u_word_dec (
      .word_in   (bank_rdata[out_bank_reg]),
      .word_out  (word_fixed),
      .err_corr  (word_corr),
      .err_uncorr(word_uncorr)
  );

  // Corrected word out
  // The macro clock arrives late after the clock tree and the decode takes
  // most of a cycle, so the word is registered and leaves one phase later.
  reg          word_out_valid_reg;
  reg          word_out_kill_reg;
  reg [WW-1:0] word_out_reg;

  always @(posedge clk) begin
    if (rst) begin
      word_out_valid_reg <= 1'b0;
      word_out_kill_reg  <= 1'b0;
    end else begin
      word_out_valid_reg <= word_read_valid;
      word_out_kill_reg  <= word_read_valid && (word_uncorr || dl_poison_reg);
    end
  end

  always @(posedge clk) begin
    word_out_reg <= word_fixed;
  end

  assign dl_valid      = dl_valid_reg;
  assign dl_input      = dl_input_reg;
  assign dl_class      = dl_class_reg;
  assign dl_seq        = dl_seq_reg;
  assign dl_anon       = dl_anon_reg;
  assign dl_word_valid = word_out_valid_reg;
  assign dl_word       = word_out_reg;
  assign dl_word_kill  = word_out_kill_reg;

  // Event flags. The list entries are checked in phases 1, 2 and 4, so a
  // cycle checks at most one of them and a word. The words of a cell
  // poisoned at its input buffer carry the error that buffer has already
  // logged, so they are not logged again.
  reg [CORR_CHECKS-1:0] corr_hit_reg;
  reg [UNCORR_CHECKS-1:0] uncorr_hit_reg;
  reg fatal_hit_reg;

  wire list_corr = (alloc_check && alloc_corr) || (link_check && link_corr) ||
      (desc_check && desc_corr) || (desc_check && desc_uncorr && input_corr);
  wire list_fatal = (alloc_check && alloc_uncorr) || (link_check && link_uncorr) || input_lost;
  wire [CORR_CHECKS-1:0] corr_found = {word_own && word_corr, list_corr};
  wire [UNCORR_CHECKS-1:0] uncorr_found = {word_own && word_uncorr, desc_check && desc_uncorr};

  // ==========================================================================
  // Copy and delivery registers
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      fresh_reg            <= {CNT_W{1'b0}};
      free_rd_ptr_reg      <= {CW{1'b0}};
      free_wr_ptr_reg      <= {CW{1'b0}};
      free_count_reg       <= {CNT_W{1'b0}};
      occupancy_reg        <= {CNT_W{1'b0}};
      alloc_fresh_reg      <= 1'b0;
      alloc_fresh_cell_reg <= {CW{1'b0}};
      alloc_cell_reg       <= {CW{1'b0}};
      poison_acc_reg       <= 1'b0;
      cp_stamp_reg         <= {STW{1'b0}};
      inj_armed_reg        <= {ARRAYS{1'b0}};
      rd_active_reg        <= 1'b0;
      rd_voq_reg           <= {QW{1'b0}};
      rd_cell_reg          <= {CW{1'b0}};
      rd_last_reg          <= 1'b0;
      next_cell_reg        <= {CW{1'b0}};
      dl_valid_reg         <= 1'b0;
      dl_input_reg         <= {PW{1'b0}};
      dl_class_reg         <= 1'b0;
      dl_seq_reg           <= {SW{1'b0}};
      dl_anon_reg          <= 1'b0;
      dl_poison_reg        <= 1'b0;
      dl_word_valid_reg    <= 1'b0;
      corr_hit_reg         <= {CORR_CHECKS{1'b0}};
      uncorr_hit_reg       <= {UNCORR_CHECKS{1'b0}};
      fatal_hit_reg        <= 1'b0;
    end else begin
      // Allocation in phase 0, checked in phase 1
      if (alloc_take) begin
        alloc_fresh_reg      <= alloc_from_fresh;
        alloc_fresh_cell_reg <= fresh_reg[CW-1:0];
        if (alloc_from_fresh) fresh_reg <= fresh_reg + 1'b1;
      end
      if (phase_1) alloc_cell_reg <= alloc_fresh_reg ? alloc_fresh_cell_reg : alloc_fixed;
      if (free_pop) free_rd_ptr_reg <= free_rd_ptr_reg + 1'b1;

      // Returned cell joins the ring at the unlink
      if (unlink) free_wr_ptr_reg <= free_wr_ptr_reg + 1'b1;
      if (free_pop) free_count_reg <= free_count_reg - 1'b1;
      else if (unlink) free_count_reg <= free_count_reg + 1'b1;
      if (alloc_take) occupancy_reg <= occupancy_reg + 1'b1;
      else if (unlink) occupancy_reg <= occupancy_reg - 1'b1;

      // Stamp of the copy being written
      if (phase_3) cp_stamp_reg <= order_count[cp_voq*STW+:STW];

      // Poison of the cell being written
      if (phase_2) poison_acc_reg <= cp_word_valid && cp_word_poison;
      else if (wr_phase) poison_acc_reg <= poison_cell;

      // Injection arms the next write of its array
      inj_armed_reg <= inj_arm | (inj_armed_reg & ~inj_write);

      // Delivery walk
      if (read_start) begin
        rd_active_reg <= 1'b1;
        rd_voq_reg    <= gnt_voq;
        rd_cell_reg   <= gnt_head;
        rd_last_reg   <= (gnt_head == tail_ptr_reg[gnt_voq]);
        dl_input_reg  <= head_input_reg[gnt_voq];
        dl_class_reg  <= gnt_class;
        dl_seq_reg    <= head_seq_reg[gnt_voq];
        dl_anon_reg   <= head_bad_reg[gnt_voq];
        dl_poison_reg <= head_poison_reg[gnt_voq] || head_bad_reg[gnt_voq];
      end else if (unlink) begin
        rd_active_reg <= 1'b0;
      end
      if (phase_5 || phase_0) dl_valid_reg <= read_start;
      if (phase_0) dl_word_valid_reg <= gnt_valid;
      else if (phase_5) dl_word_valid_reg <= 1'b0;
      if (phase_2) next_cell_reg <= link_fixed;

      // Event flags
      corr_hit_reg   <= corr_found;
      uncorr_hit_reg <= uncorr_found;
      fatal_hit_reg  <= list_fatal;
    end
  end

  assign occupancy      = occupancy_reg;
  assign evt_corr_hit   = corr_hit_reg;
  assign evt_uncorr_hit = uncorr_hit_reg;
  assign evt_fatal      = fatal_hit_reg;

  // ==========================================================================
  // List arrays
  // ==========================================================================
  // Injection flips the pattern into the low bits of the next write. The
  // input copy can be narrower than the pattern, which is then cut. A copy
  // that becomes a head at once keeps its descriptor in flops and its entry
  // is never read, so descriptor injection waits for a copy queued behind a
  // head.
  wire link_write = link_in && head_valid_reg[cp_voq];
  wire [DESC_CODE_W-1:0] desc_flip = (inj_armed_reg[`JX_INJ_DESC] && link_write) ?
      {{(DESC_CODE_W - PAT_W) {1'b0}}, inj_pattern} : {DESC_CODE_W{1'b0}};
  wire [LINK_CODE_W-1:0] link_flip = inj_armed_reg[`JX_INJ_LINK] ?
      {{(LINK_CODE_W - PAT_W) {1'b0}}, inj_pattern} : {LINK_CODE_W{1'b0}};
  wire [LINK_CODE_W-1:0] free_flip = inj_armed_reg[`JX_INJ_FREE] ?
      {{(LINK_CODE_W - PAT_W) {1'b0}}, inj_pattern} : {LINK_CODE_W{1'b0}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INPUT_CODE_W+PAT_W-1:0] input_flip_wide = (inj_armed_reg[`JX_INJ_COPY] && link_write) ?
      {{INPUT_CODE_W{1'b0}}, inj_pattern} : {(INPUT_CODE_W + PAT_W) {1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INPUT_CODE_W-1:0] input_flip = input_flip_wide[INPUT_CODE_W-1:0];

  assign inj_write[`JX_INJ_DATA] = cell_write;
  assign inj_write[`JX_INJ_DESC] = link_write;
  assign inj_write[`JX_INJ_LINK] = link_write;
  assign inj_write[`JX_INJ_FREE] = unlink;
  assign inj_write[`JX_INJ_COPY] = link_write;

  // List RAMs. Reads fall in phases 0, 1 and 3 and writes in phases 4 and 5,
  // so no entry is read in the cycle it is written and no bypass is needed.
  // Each word is checked in the phase after its read, and the RAM holds it
  // until the next read of that array. The RAMs are not reset, because every
  // entry is written before it is read.
  wire free_read = free_pop;
  wire link_read = phase_1 && rd_active_reg && !rd_last_reg;
  wire entry_read = phase_3 && rd_active_reg && !rd_last_reg;
  wire [DESC_CODE_W-1:0] desc_wdata = {cp_desc_check, cp_desc} ^ desc_flip;
  wire [INPUT_CODE_W-1:0] input_wdata = {cp_input_check, cp_input} ^ input_flip;

  // Descriptor and input copy, written and read together
  jx_tp_ram #(
      .DEPTH(CELLS),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk  (clk),
      .re   (entry_read),
      .raddr(next_cell_reg),
      .rdata(entry_rdata),
      .we   (link_in),
      .waddr(alloc_cell_reg),
      .wdata({input_wdata, desc_wdata})
  );

  // Links
  jx_tp_ram #(
      .DEPTH(CELLS),
      .WIDTH(LINK_CODE_W)
  ) u_link_ram (
      .clk  (clk),
      .re   (link_read),
      .raddr(rd_cell_reg),
      .rdata(link_rdata),
      .we   (link_write),
      .waddr(tail_ptr_reg[cp_voq]),
      .wdata({alloc_link_check, alloc_cell_reg} ^ link_flip)
  );

  // Free ring
  jx_tp_ram #(
      .DEPTH(CELLS),
      .WIDTH(LINK_CODE_W)
  ) u_free_ram (
      .clk  (clk),
      .re   (free_read),
      .raddr(free_rd_ptr_reg),
      .rdata(free_rdata),
      .we   (unlink),
      .waddr(free_wr_ptr_reg),
      .wdata({free_check, rd_cell_reg} ^ free_flip)
  );

  // ==========================================================================
  // Cell ages
  // ==========================================================================
  // A cell is linked in phase 5 and the tick falls in phase 3, so the two
  // never meet. Each cell keeps its VOQ to pick the tick of its class.
  reg [AW-1:0] cell_age_reg[0:CELLS-1];
  reg [QW-1:0] cell_voq_reg[0:CELLS-1];

  integer c;
  always @(posedge clk) begin
    for (c = 0; c < CELLS; c = c + 1) begin
      if (rst) begin
        cell_age_reg[c] <= {AW{1'b0}};
        cell_voq_reg[c] <= {QW{1'b0}};
      end else if (link_in && alloc_cell_reg == c[CW-1:0]) begin
        cell_age_reg[c] <= {AW{1'b0}};
        cell_voq_reg[c] <= cp_voq;
      end else if (age_tick_reg[cell_voq_reg[c]]) begin
        cell_age_reg[c] <= age_step(cell_age_reg[c]);
      end
    end
  end

  // ==========================================================================
  // VOQ heads and in-order flags
  // ==========================================================================
  wire [NQ-1:0] granted;
  reg  [NQ-1:0] bc_in_order;
  reg  [NQ-1:0] bc_behind;
  reg  [NP-1:0] bc_ahead;

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_granted
      assign granted[gq] = rd_active_reg && (rd_voq_reg == gq);
    end
  endgenerate

  // Broadcast compare. The upper half of seq - expected, 2048 included, is
  // behind, and the lower half apart from 0 is ahead.
  integer o;
  reg [QW-1:0] bc_voq;
  reg [SW-1:0] bc_diff;
  reg bc_hit;
  reg [NP-1:0] bc_known;
  reg [NP*STW-1:0] bc_stamp;
  reg [NP*AW-1:0] bc_age;
  always @* begin
    bc_in_order = {NQ{1'b0}};
    bc_behind   = {NQ{1'b0}};
    bc_ahead    = {NP{1'b0}};
    bc_known    = {NP{1'b0}};
    bc_stamp    = {(NP * STW) {1'b0}};
    bc_age      = {(NP * AW) {1'b0}};
    for (o = 0; o < NP; o = o + 1) begin
      bc_voq = {bc_class[o], o[PW-1:0]};
      bc_diff = head_seq_reg[bc_voq] - bc_expected[o*SW+:SW];
      bc_hit = bc_valid[o] && head_valid_reg[bc_voq] && !granted[bc_voq] && !head_bad_reg[bc_voq] &&
          (head_input_reg[bc_voq] == bc_input[o*PW+:PW]);
      bc_in_order[bc_voq] = bc_hit && (bc_diff == {SW{1'b0}});
      bc_behind[bc_voq] = bc_hit && bc_diff[SW-1];
      bc_ahead[o] = bc_hit && (bc_diff != {SW{1'b0}}) && !bc_diff[SW-1];

      // Write order of the same head, for every input
      bc_known[o] = bc_valid[o] && head_valid_reg[bc_voq] && !head_bad_reg[bc_voq];
      bc_stamp[o*STW+:STW] = head_stamp_reg[bc_voq];
      bc_age[o*AW+:AW] = age_tick_reg[bc_voq] ? age_step(head_age_reg[bc_voq]) :
          head_age_reg[bc_voq];
    end
  end

  integer q;
  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg     <= {NQ{1'b0}};
      head_poison_reg    <= {NQ{1'b0}};
      head_bad_reg       <= {NQ{1'b0}};
      in_order_reg       <= {NQ{1'b0}};
      behind_reg         <= {NQ{1'b0}};
      head_ahead_reg     <= {NP{1'b0}};
      head_known_reg     <= {NP{1'b0}};
      head_stamp_out_reg <= {(NP * STW) {1'b0}};
      head_age_out_reg   <= {(NP * AW) {1'b0}};
      for (q = 0; q < NQ; q = q + 1) begin
        head_ptr_reg[q]   <= {CW{1'b0}};
        tail_ptr_reg[q]   <= {CW{1'b0}};
        head_input_reg[q] <= {PW{1'b0}};
        head_seq_reg[q]   <= {SW{1'b0}};
        head_stamp_reg[q] <= {STW{1'b0}};
        head_age_reg[q]   <= {AW{1'b0}};
      end
    end else begin
      head_ahead_reg     <= bc_ahead;
      head_known_reg     <= bc_known;
      head_stamp_out_reg <= bc_stamp;
      head_age_out_reg   <= bc_age;
      in_order_reg       <= (in_order_reg | bc_in_order) & ~granted;
      behind_reg         <= (behind_reg | bc_behind) & ~granted;

      // Head ages step with the tick of their VOQ
      for (q = 0; q < NQ; q = q + 1) begin
        if (age_tick_reg[q]) head_age_reg[q] <= age_step(head_age_reg[q]);
      end

      // Granted head leaves in phase 4
      if (unlink) begin
        if (rd_last_reg) begin
          head_valid_reg[rd_voq_reg] <= 1'b0;
        end else begin
          head_ptr_reg[rd_voq_reg]    <= next_cell_reg;
          head_seq_reg[rd_voq_reg]    <= desc_fixed[SW-1:0];
          head_input_reg[rd_voq_reg]  <= next_input;
          head_poison_reg[rd_voq_reg] <= desc_fixed[DESC_POISON];
          head_bad_reg[rd_voq_reg]    <= desc_uncorr;
          head_stamp_reg[rd_voq_reg]  <= desc_fixed[DESC_STAMP+:STW];
          head_age_reg[rd_voq_reg]    <= cell_age_reg[next_cell_reg];
        end
        in_order_reg[rd_voq_reg] <= 1'b0;
        behind_reg[rd_voq_reg]   <= 1'b0;
      end

      // Copy joins its VOQ in phase 5
      if (link_in) begin
        tail_ptr_reg[cp_voq] <= alloc_cell_reg;
        if (!head_valid_reg[cp_voq]) begin
          head_valid_reg[cp_voq]  <= 1'b1;
          head_ptr_reg[cp_voq]    <= alloc_cell_reg;
          head_seq_reg[cp_voq]    <= cp_seq;
          head_input_reg[cp_voq]  <= cp_input;
          head_poison_reg[cp_voq] <= poison_cell;
          head_bad_reg[cp_voq]    <= 1'b0;
          head_stamp_reg[cp_voq]  <= cp_stamp_reg;
          head_age_reg[cp_voq]    <= {AW{1'b0}};
          in_order_reg[cp_voq]    <= 1'b0;
          behind_reg[cp_voq]      <= 1'b0;
        end
      end
    end
  end

  // Head age flags
  wire [NQ-1:0] age_aged;
  wire [NQ-1:0] age_hold;

  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_age_flag
      assign age_aged[gq] = (head_age_reg[gq] >= AGED_AGE);
      assign age_hold[gq] = (head_age_reg[gq] >= HOLD_AGE);
    end
  endgenerate

  // The grant of the SC reaches the buffer in its first cycle, so it is left
  // out here to keep reserve_ok and head_aged flop outputs. The matcher masks
  // the VOQ it has just granted itself.
  assign reserve_ok = head_valid_reg & ~granted & (in_order_reg | behind_reg | head_bad_reg);
  assign head_aged  = head_valid_reg & ~granted & age_aged;
  assign head_hold  = head_valid_reg & age_hold;
  assign head_ahead = head_ahead_reg;
  assign head_known = head_known_reg;
  assign head_stamp = head_stamp_out_reg;
  assign head_age   = head_age_out_reg;

endmodule
