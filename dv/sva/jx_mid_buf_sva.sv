// ============================================================================
// jx_mid_buf_sva.sv : middle buffer bank, list and delivery checks
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_mid_buf_sva #(
    parameter integer CORR_CHECKS   = `JX_MB_CORR_CHECKS,
    parameter integer UNCORR_CHECKS = `JX_MB_UNCORR_CHECKS
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       sc_start,
    input wire [    `JX_PHASE_W-1:0] sc_phase,
    input wire                       cp_valid,
    input wire [     `JX_PORT_W-1:0] cp_output,
    input wire                       cp_class,
    input wire [     `JX_PORT_W-1:0] cp_input,
    input wire [      `JX_SEQ_W-1:0] cp_seq,
    input wire                       cp_word_valid,
    input wire                       cp_word_poison,
    input wire                       gnt_valid,
    input wire [     `JX_PORT_W-1:0] gnt_output,
    input wire                       gnt_class,
    input wire                       dl_valid,
    input wire                       dl_anon,
    input wire                       dl_word_valid,
    input wire                       dl_word_kill,
    input wire [ `JX_NUM_QUEUES-1:0] reserve_ok,
    input wire [ `JX_NUM_QUEUES-1:0] head_aged,
    input wire [ `JX_NUM_QUEUES-1:0] head_hold,
    input wire [ `JX_CELL_CNT_W-1:0] occupancy,
    // Internal state
    input wire [      `JX_WORDS-1:0] bank_wr_sel,
    input wire [      `JX_WORDS-1:0] bank_rd_sel,
    input wire                       free_pop,
    input wire                       unlink,
    input wire                       rd_last_reg,
    input wire                       dl_poison_reg,
    input wire [ `JX_CELL_CNT_W-1:0] free_count_reg,
    input wire [ `JX_CELL_CNT_W-1:0] fresh_reg,
    input wire [ `JX_NUM_QUEUES-1:0] head_valid_reg,
    input wire [ `JX_NUM_QUEUES-1:0] granted,
    input wire                       evt_fatal,
    // List RAM controls
    input wire                       free_read,
    input wire                       link_read,
    input wire                       entry_read,
    input wire                       link_in,
    input wire                       link_write,
    input wire                       alloc_check,
    input wire                       link_check,
    input wire                       desc_check,
    // Checks and event counts
    input wire                       word_own,
    input wire                       word_corr,
    input wire                       word_uncorr,
    input wire                       alloc_corr,
    input wire                       alloc_uncorr,
    input wire                       link_corr,
    input wire                       link_uncorr,
    input wire                       desc_corr,
    input wire                       desc_uncorr,
    input wire                       input_corr,
    input wire                       input_uncorr,
    input wire [    CORR_CHECKS-1:0] evt_corr_hit,
    input wire [  UNCORR_CHECKS-1:0] evt_uncorr_hit,
    // Write stamps and epoch ages
    input wire [  `JX_NUM_PORTS-1:0] bc_valid,
    input wire [  `JX_NUM_PORTS-1:0] bc_class,
    input wire [  `JX_NUM_PORTS-1:0] head_ahead,
    input wire [  `JX_NUM_PORTS-1:0] head_known,
    input wire [`JX_NUM_PORTS*`JX_STAMP_W-1:0] head_stamp,
    input wire [`JX_NUM_PORTS*`JX_EPOCH_AGE_W-1:0] head_age,
    input wire [`JX_NUM_QUEUES*`JX_STAMP_W-1:0] order_count,
    input wire [ `JX_NUM_QUEUES-1:0] order_tick,
    input wire [ `JX_NUM_QUEUES-1:0] age_tick_reg,
    input wire [     `JX_STAMP_W-1:0] cp_stamp_reg,
    input wire [`JX_INJ_MB_ARRAYS-1:0] inj_armed_reg,
    input wire [     `JX_CELL_W-1:0] alloc_cell_reg,
    input wire [    `JX_QUEUE_W-1:0] rd_voq_reg,
    input wire [     `JX_CELL_W-1:0] next_cell_reg,
    input wire [ `JX_NUM_QUEUES-1:0] head_bad_reg,
    input wire [     `JX_CELL_W-1:0] head_ptr_reg   [`JX_NUM_QUEUES],
    input wire [     `JX_STAMP_W-1:0] head_stamp_reg [`JX_NUM_QUEUES],
    input wire [`JX_EPOCH_AGE_W-1:0] head_age_reg   [`JX_NUM_QUEUES],
    input wire [`JX_EPOCH_AGE_W-1:0] cell_age_reg   [`JX_CELLS],
    input wire [    `JX_QUEUE_W-1:0] cell_voq_reg   [`JX_CELLS]
);

  localparam int NQ = `JX_NUM_QUEUES;
  localparam int QW = `JX_QUEUE_W;
  localparam int CNT_W = `JX_CELL_CNT_W;
  localparam logic [CNT_W-1:0] CELLS = `JX_CELLS;
  localparam int NP = `JX_NUM_PORTS;
  localparam int PW = `JX_PORT_W;
  localparam int CW = `JX_CELL_W;
  localparam int STW = `JX_STAMP_W;
  localparam int AW = `JX_EPOCH_AGE_W;
  localparam int EPOCH_W = `JX_EPOCH_W;

  wire [QW-1:0] cp_voq = {cp_class, cp_output};
  wire [QW-1:0] gnt_voq = {gnt_class, gnt_output};

  // ==========================================================================
  // Banks
  // ==========================================================================
  a_bank_once :
  assert property (@(posedge clk) disable iff (rst) (bank_wr_sel & bank_rd_sel) == '0);

  a_bank_write_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(bank_wr_sel));

  a_bank_read_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(bank_rd_sel));

  a_write_phase :
  assert property (@(posedge clk) disable iff (rst)
      bank_wr_sel != '0 |-> sc_phase >= 3'd2 && sc_phase <= 3'd5);

  a_read_phase :
  assert property (@(posedge clk) disable iff (rst) bank_rd_sel != '0 |-> sc_phase <= 3'd3);

  // ==========================================================================
  // List RAMs
  // ==========================================================================
  a_free_read_phase :
  assert property (@(posedge clk) disable iff (rst) free_read |-> sc_start);

  a_link_read_phase :
  assert property (@(posedge clk) disable iff (rst) link_read |-> sc_phase == 3'd1);

  a_entry_read_phase :
  assert property (@(posedge clk) disable iff (rst) entry_read |-> sc_phase == 3'd3);

  a_entry_write_phase :
  assert property (@(posedge clk) disable iff (rst) link_in |-> sc_phase == 3'd5);

  a_link_write_phase :
  assert property (@(posedge clk) disable iff (rst) link_write |-> link_in);

  a_free_write_phase :
  assert property (@(posedge clk) disable iff (rst) unlink |-> sc_phase == 3'd4);

  // Every checked word comes from a read in the cycle before
  a_free_word_read :
  assert property (@(posedge clk) disable iff (rst) alloc_check |-> $past(free_read));

  a_link_word_read :
  assert property (@(posedge clk) disable iff (rst) link_check |-> $past(link_read));

  a_entry_word_read :
  assert property (@(posedge clk) disable iff (rst) desc_check |-> $past(entry_read));

  // ==========================================================================
  // Inputs held through the SC
  // ==========================================================================
  // Copy fields change only on the edge that ends phase 5, which comes before
  // the idle cycles of a stretch
  a_cp_held :
  assert property (@(posedge clk) disable iff (rst) $past(
      sc_phase
  ) != 3'd5 |-> $stable(
      {cp_valid, cp_output, cp_class, cp_input, cp_seq}
  ));

  a_gnt_held :
  assert property (@(posedge clk) disable iff (rst) $past(
      sc_phase
  ) != 3'd5 |-> $stable(
      {gnt_valid, gnt_output, gnt_class}
  ));

  a_cp_word_phase :
  assert property (@(posedge clk) disable iff (rst)
      cp_word_valid |-> cp_valid && sc_phase >= 3'd2 && sc_phase <= 3'd5);

  a_cp_word_all :
  assert property (@(posedge clk) disable iff (rst)
      cp_valid && sc_phase >= 3'd2 && sc_phase <= 3'd5 |-> cp_word_valid);

  a_poison_word :
  assert property (@(posedge clk) disable iff (rst) cp_word_poison |-> cp_word_valid);

  // ==========================================================================
  // Free list and occupancy
  // ==========================================================================
  // An uncorrectable link or free-list entry breaks the lists by design, so
  // the list checks stop at the first evt_fatal until the next reset.
  logic fatal_seen;

  always_ff @(posedge clk) begin
    if (rst) fatal_seen <= 1'b0;
    else if (evt_fatal) fatal_seen <= 1'b1;
  end

  a_free_underflow :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      free_pop |-> free_count_reg != '0);

  a_free_overflow :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      unlink |-> free_count_reg + (CELLS - fresh_reg) < CELLS);

  a_free_sum :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      occupancy + free_count_reg + (CELLS - fresh_reg) == CELLS);

  a_room_for_copy :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      sc_start && cp_valid |-> occupancy < CELLS);

  // ==========================================================================
  // VOQ lists against the copies and grants seen at the ports
  // ==========================================================================
  // Linked copies per VOQ: a copy joins in phase 5, a granted head leaves in
  // phase 4 of its delivery SC.
  logic [CNT_W-1:0] linked     [NQ];
  logic             grant_open;
  logic [   QW-1:0] grant_voq;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int v = 0; v < NQ; v++) linked[v] <= '0;
      grant_open <= 1'b0;
      grant_voq  <= '0;
    end else begin
      for (int v = 0; v < NQ; v++) begin
        linked[v] <= linked[v] + CNT_W'(sc_phase == 3'd5 && cp_valid && cp_voq == QW'(v)) -
            CNT_W'(sc_phase == 3'd4 && grant_open && grant_voq == QW'(v));
      end
      if (sc_start) begin
        grant_open <= gnt_valid;
        grant_voq  <= gnt_voq;
      end else if (sc_phase == 3'd4) begin
        grant_open <= 1'b0;
      end
    end
  end

  // A grant only for a VOQ that holds an ungranted cell
  a_grant_has_cell :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      sc_start && gnt_valid |-> linked[gnt_voq] != '0 && head_valid_reg[gnt_voq]);

  a_unlink_last :
  assert property (@(posedge clk) disable iff (rst || fatal_seen)
      unlink |-> rd_last_reg == (linked[grant_voq] == CNT_W'(1)));

  generate
    for (genvar gv = 0; gv < NQ; gv++) begin : g_voq
      a_head_valid :
      assert property (@(posedge clk) disable iff (rst || fatal_seen)
          head_valid_reg[gv] == (linked[gv] != '0));

      a_reserve_head :
      assert property (@(posedge clk) disable iff (rst || fatal_seen)
          reserve_ok[gv] |-> head_valid_reg[gv] && !granted[gv]);
    end
  endgenerate

  // Aged and hold flags of every head, from its epoch age
  generate
    for (genvar gv = 0; gv < NQ; gv++) begin : g_age_flag
      a_head_aged :
      assert property (@(posedge clk) disable iff (rst)
          head_aged[gv] == (head_valid_reg[gv] && !granted[gv] &&
                            int'(head_age_reg[gv]) >= `JX_AGED_AGE));

      a_head_hold :
      assert property (@(posedge clk) disable iff (rst)
          head_hold[gv] == (head_valid_reg[gv] && int'(head_age_reg[gv]) >= `JX_HOLD_AGE));
    end
  endgenerate

  // ==========================================================================
  // Delivery
  // ==========================================================================
  a_dl_phase :
  assert property (@(posedge clk) disable iff (rst)
      dl_valid |-> sc_phase >= 3'd1 && sc_phase <= 3'd5);

  a_dl_after_grant :
  assert property (@(posedge clk) disable iff (rst) sc_start && gnt_valid |=> dl_valid [* 5]);

  a_dl_word_phase :
  assert property (@(posedge clk) disable iff (rst)
      dl_word_valid |-> dl_valid && sc_phase >= 3'd2 && sc_phase <= 3'd5);

  a_dl_words :
  assert property (@(posedge clk) disable iff (rst) sc_start && gnt_valid |=> ##1 dl_word_valid [* 4]);

  a_kill_poison :
  assert property (@(posedge clk) disable iff (rst)
      dl_word_valid && (dl_poison_reg || dl_anon) |-> dl_word_kill);

  a_kill_only_valid :
  assert property (@(posedge clk) disable iff (rst) dl_word_kill |-> dl_word_valid);

  // ==========================================================================
  // ECC events
  // ==========================================================================
  // Every check that finds an error raises exactly one flag of its kind in
  // the next cycle. The input copy is used only for a lost descriptor.
  wire desc_lost = desc_check && desc_uncorr;

  int  corr_found;
  int  uncorr_found;
  int  fatal_found;

  always_comb begin
    corr_found = int'(word_own && word_corr) + int'(alloc_check && alloc_corr) +
        int'(link_check && link_corr) + int'(desc_check && desc_corr) +
        int'(desc_lost && input_corr);
    uncorr_found = int'(word_own && word_uncorr) + int'(desc_lost);
    fatal_found = int'(alloc_check && alloc_uncorr) + int'(link_check && link_uncorr) +
        int'(desc_lost && input_uncorr);
  end

  a_evt_corr_flags :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> $countones(
      evt_corr_hit
  ) == $past(
      corr_found
  ));

  a_evt_uncorr_flags :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> $countones(
      evt_uncorr_hit
  ) == $past(
      uncorr_found
  ));

  a_evt_fatal_count :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> int'(evt_fatal) == $past(
      fatal_found
  ));

  // The list entries are checked in different phases
  a_list_checks_apart :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {alloc_check, link_check, desc_check}
  ));

  // ==========================================================================
  // Write stamps and epoch ages
  // ==========================================================================
  function automatic logic [AW-1:0] age_step(logic [AW-1:0] age);
    return (&age) ? age : age + 1'b1;
  endfunction

  // On wires declared inside a generate loop, $past, $stable and |=> give
  // wrong results in Verilator 5.052. The values of the cycle before are
  // therefore kept in registers here and compared with |->.
  logic              live_q;
  logic [NQ*STW-1:0] order_count_q;
  logic [    NQ-1:0] order_tick_q;

  // --------------------------------------------------------------------------
  // Class counts and ticks of the outputs
  // --------------------------------------------------------------------------
  // A count steps by one into phase 2 of every SC in which a buffer takes a
  // copy of its VOQ, the copy of this buffer included, and holds otherwise.
  // Its tick falls in that phase 2, exactly when the step starts an epoch.
  logic [NQ-1:0] count_held;
  logic [NQ-1:0] count_stepped;
  logic [NQ-1:0] epoch_first;

  always_comb begin
    for (int v = 0; v < NQ; v++) begin
      count_held[v]    = order_count[v*STW+:STW] == order_count_q[v*STW+:STW];
      count_stepped[v] = order_count[v*STW+:STW] == order_count_q[v*STW+:STW] + 1'b1;
      epoch_first[v]   = count_stepped[v] && order_count[v*STW+:EPOCH_W] == '0;
    end
  end

  a_order_count_hold :
  assert property (@(posedge clk) disable iff (rst)
      live_q && sc_phase != 3'd2 |-> count_held == '1);

  a_order_count_step :
  assert property (@(posedge clk) disable iff (rst)
      live_q && sc_phase == 3'd2 |-> (count_held | count_stepped) == '1);

  a_order_count_copy :
  assert property (@(posedge clk) disable iff (rst)
      live_q && sc_phase == 3'd2 && cp_valid |-> count_stepped[cp_voq]);

  a_order_tick :
  assert property (@(posedge clk) disable iff (rst)
      live_q |-> order_tick == (epoch_first & {NQ{sc_phase == 3'd2}}));

  // --------------------------------------------------------------------------
  // Ticks and stamps of this buffer
  // --------------------------------------------------------------------------
  // The tick is registered, so it is applied in phase 3, which holds no link
  // and no unlink
  a_age_tick_reg :
  assert property (@(posedge clk) disable iff (rst) live_q |-> age_tick_reg == order_tick_q);

  a_age_tick_phase :
  assert property (@(posedge clk) disable iff (rst) age_tick_reg != '0 |-> sc_phase == 3'd3);

  // The stamp of a copy is the class count of its VOQ in phase 3 of its SC,
  // taken in phase 3 and held to the link in phase 5
  logic [STW-1:0] stamp_seen;

  a_cp_stamp_taken :
  assert property (@(posedge clk) disable iff (rst)
      live_q && sc_phase == 3'd4 |-> cp_stamp_reg == stamp_seen);

  a_cp_stamp_held :
  assert property (@(posedge clk) disable iff (rst) live_q && sc_phase == 3'd5 |-> $stable(
      cp_stamp_reg
  ));

  // Stamp and VOQ written with every cell, and whether an injection hit its
  // descriptor, which can then decode to any value
  logic [      STW-1:0] stamp_written[`JX_CELLS];
  logic [       QW-1:0] voq_written  [`JX_CELLS];
  logic                 desc_hit     [`JX_CELLS];
  logic [`JX_CELLS-1:0] cell_used;

  wire  [       AW-1:0] next_age = cell_age_reg[next_cell_reg];
  logic [      STW-1:0] stamp_seen_q;
  logic [       AW-1:0] next_age_q;

  always_ff @(posedge clk) begin
    live_q        <= !rst;
    order_count_q <= order_count;
    order_tick_q  <= order_tick;
    stamp_seen_q  <= stamp_seen;
    next_age_q    <= next_age;
    if (sc_phase == 3'd3) stamp_seen <= order_count[cp_voq*STW+:STW];
    if (rst) cell_used <= '0;
    else if (link_in) cell_used[alloc_cell_reg] <= 1'b1;
    if (link_in) begin
      stamp_written[alloc_cell_reg] <= stamp_seen;
      voq_written[alloc_cell_reg]   <= cp_voq;
      desc_hit[alloc_cell_reg]      <= inj_armed_reg[`JX_INJ_DESC] && link_write;
    end
  end

  // A cell keeps the VOQ it was linked into and steps its age with the tick
  // of that VOQ
  generate
    for (genvar gc = 0; gc < `JX_CELLS; gc++) begin : g_cell_age
      wire          linked = link_in && alloc_cell_reg == CW'(gc);
      wire [AW-1:0] age = cell_age_reg[gc];
      wire          tick = age_tick_reg[voq_written[gc]];
      logic          linked_q;
      logic          tick_q;
      logic [AW-1:0] age_q;

      always_ff @(posedge clk) begin
        linked_q <= linked;
        tick_q   <= tick;
        age_q    <= age;
      end

      a_cell_age_link :
      assert property (@(posedge clk) disable iff (rst) live_q && linked_q |-> age == '0);

      a_cell_voq :
      assert property (@(posedge clk) disable iff (rst)
          cell_used[gc] |-> cell_voq_reg[gc] == voq_written[gc]);

      a_cell_age_tick :
      assert property (@(posedge clk) disable iff (rst)
          live_q && cell_used[gc] && tick_q && !linked_q |-> age == age_step(age_q));

      a_cell_age_hold :
      assert property (@(posedge clk) disable iff (rst)
          live_q && cell_used[gc] && !tick_q && !linked_q |-> age == age_q);
    end

    // A head steps its age with the tick of its own VOQ
    for (genvar gv = 0; gv < NQ; gv++) begin : g_head_age
      wire           head_linked = link_in && cp_voq == QW'(gv) && !head_valid_reg[gv];
      wire           head_loaded = unlink && !rd_last_reg && rd_voq_reg == QW'(gv);
      wire           tick = age_tick_reg[gv];
      wire [ AW-1:0] age = head_age_reg[gv];
      wire [STW-1:0] stamp = head_stamp_reg[gv];
      wire [ CW-1:0] head_cell = head_ptr_reg[gv];
      logic           head_linked_q;
      logic           head_loaded_q;
      logic           tick_q;
      logic [ AW-1:0] age_q;
      logic [STW-1:0] stamp_q;
      wire            head_kept = live_q && !head_linked_q && !head_loaded_q;

      always_ff @(posedge clk) begin
        head_linked_q <= head_linked;
        head_loaded_q <= head_loaded;
        tick_q        <= tick;
        age_q         <= age;
        stamp_q       <= stamp;
      end

      a_head_first :
      assert property (@(posedge clk) disable iff (rst)
          live_q && head_linked_q |-> age == '0 && stamp == stamp_seen_q);

      a_head_next :
      assert property (@(posedge clk) disable iff (rst)
          live_q && head_loaded_q |-> age == next_age_q);

      a_head_age_tick :
      assert property (@(posedge clk) disable iff (rst)
          head_kept && tick_q |-> age == age_step(age_q) && stamp == stamp_q);

      a_head_age_hold :
      assert property (@(posedge clk) disable iff (rst)
          head_kept && !tick_q |-> age == age_q && stamp == stamp_q);

      // Every head carries the age of its cell and the stamp written with it
      a_head_age_cell :
      assert property (@(posedge clk) disable iff (rst || fatal_seen)
          head_valid_reg[gv] |-> age == cell_age_reg[head_cell]);

      a_head_stamp_cell :
      assert property (@(posedge clk) disable iff (rst || fatal_seen)
          head_valid_reg[gv] && !head_bad_reg[gv] && !desc_hit[head_cell] |->
          stamp == stamp_written[head_cell]);
    end

    // The report of output o is the head of VOQ (bc_class[o], o) one cycle
    // before, with the age it has after that cycle's tick of the VOQ
    for (genvar go = 0; go < NP; go++) begin : g_report
      wire [ QW-1:0] voq = {bc_class[go], PW'(go)};
      wire           known = bc_valid[go] && head_valid_reg[voq] && !head_bad_reg[voq];
      wire [STW-1:0] stamp = head_stamp_reg[voq];
      wire [ AW-1:0] age = age_tick_reg[voq] ? age_step(head_age_reg[voq]) : head_age_reg[voq];
      logic           known_q;
      logic [STW-1:0] stamp_q;
      logic [ AW-1:0] age_q;

      always_ff @(posedge clk) begin
        known_q <= known;
        stamp_q <= stamp;
        age_q   <= age;
      end

      a_known :
      assert property (@(posedge clk) disable iff (rst) live_q |-> head_known[go] == known_q);

      a_stamp :
      assert property (@(posedge clk) disable iff (rst)
          head_known[go] |-> head_stamp[go*STW+:STW] == stamp_q);

      a_age :
      assert property (@(posedge clk) disable iff (rst)
          head_known[go] |-> head_age[go*AW+:AW] == age_q);

      a_ahead_known :
      assert property (@(posedge clk) disable iff (rst) head_ahead[go] |-> head_known[go]);
    end
  endgenerate

endmodule

bind jx_mid_buf jx_mid_buf_sva u_sva (
    .clk           (clk),
    .rst           (rst),
    .sc_start      (sc_start),
    .sc_phase      (sc_phase),
    .cp_valid      (cp_valid),
    .cp_output     (cp_output),
    .cp_class      (cp_class),
    .cp_input      (cp_input),
    .cp_seq        (cp_seq),
    .cp_word_valid (cp_word_valid),
    .cp_word_poison(cp_word_poison),
    .gnt_valid     (gnt_valid),
    .gnt_output    (gnt_output),
    .gnt_class     (gnt_class),
    .dl_valid      (dl_valid),
    .dl_anon       (dl_anon),
    .dl_word_valid (dl_word_valid),
    .dl_word_kill  (dl_word_kill),
    .reserve_ok    (reserve_ok),
    .head_aged     (head_aged),
    .head_hold     (head_hold),
    .occupancy     (occupancy),
    .bank_wr_sel   (bank_wr_sel),
    .bank_rd_sel   (bank_rd_sel),
    .free_pop      (free_pop),
    .unlink        (unlink),
    .rd_last_reg   (rd_last_reg),
    .dl_poison_reg (dl_poison_reg),
    .free_count_reg(free_count_reg),
    .fresh_reg     (fresh_reg),
    .head_valid_reg(head_valid_reg),
    .granted       (granted),
    .evt_fatal     (evt_fatal),
    .free_read     (free_read),
    .link_read     (link_read),
    .entry_read    (entry_read),
    .link_in       (link_in),
    .link_write    (link_write),
    .alloc_check   (alloc_check),
    .link_check    (link_check),
    .desc_check    (desc_check),
    .word_own      (word_own),
    .word_corr     (word_corr),
    .word_uncorr   (word_uncorr),
    .alloc_corr    (alloc_corr),
    .alloc_uncorr  (alloc_uncorr),
    .link_corr     (link_corr),
    .link_uncorr   (link_uncorr),
    .desc_corr     (desc_corr),
    .desc_uncorr   (desc_uncorr),
    .input_corr    (input_corr),
    .input_uncorr  (input_uncorr),
    .evt_corr_hit  (evt_corr_hit),
    .evt_uncorr_hit(evt_uncorr_hit),
    .bc_valid      (bc_valid),
    .bc_class      (bc_class),
    .head_ahead    (head_ahead),
    .head_known    (head_known),
    .head_stamp    (head_stamp),
    .head_age      (head_age),
    .order_count   (order_count),
    .order_tick    (order_tick),
    .age_tick_reg  (age_tick_reg),
    .cp_stamp_reg  (cp_stamp_reg),
    .inj_armed_reg (inj_armed_reg),
    .alloc_cell_reg(alloc_cell_reg),
    .rd_voq_reg    (rd_voq_reg),
    .next_cell_reg (next_cell_reg),
    .head_bad_reg  (head_bad_reg),
    .head_ptr_reg  (head_ptr_reg),
    .head_stamp_reg(head_stamp_reg),
    .head_age_reg  (head_age_reg),
    .cell_age_reg  (cell_age_reg),
    .cell_voq_reg  (cell_voq_reg)
);
