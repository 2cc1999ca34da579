// ============================================================================
// jx_ibm_sva.sv : input buffer manager checks
// ============================================================================

`include "jx_defs.vh"
`include "jx_reg_defs.vh"

module jx_ibm_sva (
    input wire                                      clk,
    input wire                                      rst,
    input wire                                      sc_start,
    input wire [                   `JX_PHASE_W-1:0] sc_phase,
    input wire [                `JX_SC_COUNT_W-1:0] sc_count,
    input wire [                     `JX_AGE_W-1:0] cfg_age_limit,
    input wire                                      free_valid,
    input wire                                      free_take,
    input wire                                      s_ibw_valid,
    input wire                                      s_ibw_ready,
    input wire [                    `JX_CELL_W-1:0] s_ibw_cell,
    input wire [                `JX_WORD_IDX_W-1:0] s_ibw_word,
    input wire [                    `JX_WORD_W-1:0] s_ibw_data,
    input wire                                      enq_valid,
    input wire [                     `JX_FCN_W-1:0] enq_fcn,
    input wire [                 `JX_NUM_PORTS-1:0] enq_fanout,
    input wire [`JX_NUM_CLASSES*`JX_CELL_CNT_W-1:0] count,
    input wire                                      sel_enq_valid,
    input wire [                `JX_NUM_QUEUES-1:0] queue_aged,
    input wire                                      dq_valid,
    input wire [                   `JX_QUEUE_W-1:0] dq_queue,
    input wire                                      rd_word_valid,
    input wire                                      rd_word_poison,
    // Internal state
    input wire [ `JX_NUM_QUEUES*`JX_CELL_CNT_W-1:0] qcount_reg,
    input wire                                      deq_step,
    input wire                                      readout,
    input wire [                   `JX_QUEUE_W-1:0] alloc_queue_reg,
    input wire                                      copy_class_reg,
    input wire [                     `JX_WORDS-1:0] bank_read,
    input wire [                     `JX_WORDS-1:0] bank_write,
    input wire [                      `JX_CELL_W:0] ring_count_reg,
    input wire                                      push_a,
    input wire                                      push_b,
    input wire                                      ring_fetch,
    input wire                                      fetch_valid_reg,
    input wire                                      init_reg,
    input wire                                      pop,
    input wire                                      free_valid_reg,
    input wire                                      deq_read,
    input wire                                      link_hit,
    input wire                                      enq_valid_reg,
    input wire [                   `JX_QUEUE_W-1:0] enq_queue_reg,
    // Checks and event counts
    input wire                                      word_due,
    input wire                                      data_corr,
    input wire                                      data_uncorr,
    input wire                                      desc_corr,
    input wire                                      desc_uncorr,
    input wire                                      copy_corr,
    input wire                                      copy_uncorr,
    input wire                                      link_used,
    input wire                                      link_corr,
    input wire                                      link_uncorr,
    input wire                                      ring_corr,
    input wire                                      ring_uncorr,
    input wire [            `JX_IB_CORR_CHECKS-1:0] evt_corr_hit,
    input wire [          `JX_IB_UNCORR_CHECKS-1:0] evt_uncorr_hit,
    input wire [           `JX_IB_FATAL_CHECKS-1:0] evt_fatal_hit
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer CELLS = `JX_CELLS;

  // --------------------------------------------------------------------------
  // Free list
  // --------------------------------------------------------------------------
  a_free_no_underflow :
  assert property (@(posedge clk) disable iff (rst) free_take |-> free_valid);

  a_ring_bound :
  assert property (@(posedge clk) disable iff (rst) ring_count_reg <= CELLS);

  a_ring_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      int'(ring_count_reg) + int'(push_a) + int'(push_b) - int'(ring_fetch) <= CELLS);

  a_ring_fetch_nonempty :
  assert property (@(posedge clk) disable iff (rst) ring_fetch |-> ring_count_reg != 0);

  a_pop_fetched :
  assert property (@(posedge clk) disable iff (rst) pop |-> fetch_valid_reg);

  // Nothing leaves the ring until the sweep has pushed every cell
  a_sweep_holds_ring :
  assert property (@(posedge clk) disable iff (rst)
      init_reg |-> !ring_fetch && !fetch_valid_reg && !free_valid_reg);

  // Only the push of a one-cell queue writes the link that a dequeue reads
  a_link_hit_one_cell :
  assert property (@(posedge clk) disable iff (rst)
      (deq_read && link_hit) |-> (enq_valid_reg && (enq_queue_reg == dq_queue) &&
      (qcount_reg[dq_queue*CNT_W+:CNT_W] == 1)));

  c_link_bypass :
  cover property (@(posedge clk) disable iff (rst) deq_read && link_hit);

  // --------------------------------------------------------------------------
  // Word writes
  // --------------------------------------------------------------------------
  a_ibw_hold :
  assert property (@(posedge clk) disable iff (rst)
      (s_ibw_valid && !s_ibw_ready) |=> (s_ibw_valid && $stable(
      s_ibw_cell
  ) && $stable(
      s_ibw_word
  ) && $stable(
      s_ibw_data
  )));

  a_bank_exclusive :
  assert property (@(posedge clk) disable iff (rst) (bank_read & bank_write) == '0);

  // Bank 0 is read in phase 5, bank b in phase b-1
  a_bank_read_phase :
  assert property (@(posedge clk) disable iff (rst)
      (bank_read == '0) || ((sc_phase == 3'd5) && (bank_read == 4'b0001)) ||
      ((sc_phase <= 3'd2) && (bank_read == (4'b0010 << sc_phase))));

  a_poison_valid :
  assert property (@(posedge clk) disable iff (rst) rd_word_poison |-> rd_word_valid);

  // --------------------------------------------------------------------------
  // Enqueue and dequeue
  // --------------------------------------------------------------------------
  a_enq_fields :
  assert property (@(posedge clk) disable iff (rst)
      enq_valid |-> (enq_fcn >= 1 && enq_fcn <= P && enq_fanout != '0 &&
      $countones(
      enq_fanout
  ) <= int'(enq_fcn)));

  a_enq_reported_once :
  assert property (@(posedge clk) disable iff (rst) sel_enq_valid == $past(enq_valid));

  a_dq_nonempty :
  assert property (@(posedge clk) disable iff (rst)
      (sc_start && dq_valid) |-> qcount_reg[dq_queue*CNT_W+:CNT_W] != '0);

  // --------------------------------------------------------------------------
  // Queue counts against stored cells
  // --------------------------------------------------------------------------
  // Cells dequeued but not yet read out, per class
  logic [CNT_W-1:0] taken_reg[2];

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (rst) taken_reg[c] <= '0;
      else
        taken_reg[c] <= taken_reg[c] + CNT_W'(deq_step && (alloc_queue_reg[QW-1] == c[0])) -
            CNT_W'(readout && (copy_class_reg == c[0]));
    end
  end

  function automatic int class_cells(input logic [NQ*CNT_W-1:0] counts, input int cls);
    int sum = 0;
    for (int q = 0; q < P; q++) sum += int'(counts[(cls*P+q)*CNT_W+:CNT_W]);
    return sum;
  endfunction

  function automatic bit aged_nonempty(input logic [NQ*CNT_W-1:0] counts,
                                       input logic [NQ-1:0] aged);
    for (int q = 0; q < NQ; q++) if (aged[q] && counts[q*CNT_W+:CNT_W] == '0) return 1'b0;
    return 1'b1;
  endfunction

  a_count_high :
  assert property (@(posedge clk) disable iff (rst) int'(count[0+:CNT_W]) == class_cells(
      qcount_reg, 0
  ) + int'(taken_reg[0]));

  a_count_low :
  assert property (@(posedge clk) disable iff (rst) int'(count[CNT_W+:CNT_W]) == class_cells(
      qcount_reg, 1
  ) + int'(taken_reg[1]));

  a_stored_bound :
  assert property (@(posedge clk) disable iff (rst) int'(count[0+:CNT_W]) + int'(count[CNT_W+:CNT_W]) <= CELLS);

  a_aged_nonempty :
  assert property (@(posedge clk) disable iff (rst) aged_nonempty(qcount_reg, queue_aged));

  // --------------------------------------------------------------------------
  // Head age
  // --------------------------------------------------------------------------
  // A queue head is stamped with the SC in which it became head, and in
  // phase 0 of SC n its flag is (n - stamp) mod 2^16 >= age_limit, with the
  // limit of the cycle that computed the flag. A head that has waited a whole
  // sc_count wrap stays aged. A raised limit is not checked until the next
  // head, because an aged flag is allowed to stay set.
  localparam int SCW = `JX_SC_COUNT_W;

  logic [SCW-1:0] age_stamp[NQ];
  logic [NQ-1:0] age_wrapped;
  logic [NQ-1:0] age_raised;
  logic [`JX_AGE_W-1:0] limit_prev;
  logic [NQ-1:0] new_head;
  logic [NQ-1:0] age_due;
  logic [NQ-1:0] new_head_prev;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      new_head[q] = (deq_step && alloc_queue_reg == QW'(q)) ||
          (enq_valid_reg && enq_queue_reg == QW'(q) && qcount_reg[q*CNT_W+:CNT_W] == '0);
      age_due[q] = age_wrapped[q] || (SCW'(sc_count - age_stamp[q]) >= SCW'(limit_prev));
    end
  end

  always_ff @(posedge clk) begin
    limit_prev    <= cfg_age_limit;
    new_head_prev <= new_head;
    for (int q = 0; q < NQ; q++) begin
      if (rst || new_head[q]) begin
        age_stamp[q]   <= sc_count;
        age_wrapped[q] <= 1'b0;
        age_raised[q]  <= 1'b0;
      end else begin
        if (sc_start && SCW'(sc_count - age_stamp[q]) == '1) age_wrapped[q] <= 1'b1;
        if (cfg_age_limit > limit_prev) age_raised[q] <= 1'b1;
      end
    end
  end

  generate
    for (genvar gq = 0; gq < NQ; gq++) begin : g_age
      a_head_aged :
      assert property (@(posedge clk) disable iff (rst)
          sc_start && qcount_reg[gq*CNT_W+:CNT_W] != '0 && !age_raised[gq] |->
          queue_aged[gq] == age_due[gq]);
    end
  endgenerate

  c_aged_new_head :
  cover property (@(posedge clk) disable iff (rst) sc_start && (queue_aged & new_head_prev) != '0);

  // --------------------------------------------------------------------------
  // ECC events
  // --------------------------------------------------------------------------
  // Every check that finds an error raises exactly one flag of its kind in
  // the next cycle. The second copy is used only for a lost descriptor.
  wire desc_lost = deq_step && desc_uncorr;

  int  corr_found;
  int  uncorr_found;
  int  fatal_found;

  always_comb begin
    corr_found = int'(word_due && data_corr) + int'(deq_step && desc_corr) +
        int'(desc_lost && copy_corr) + int'(link_used && link_corr) + int'(pop && ring_corr);
    uncorr_found = int'(word_due && data_uncorr) + int'(desc_lost);
    fatal_found = int'(desc_lost && copy_uncorr) + int'(link_used && link_uncorr) +
        int'(pop && ring_uncorr);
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

  a_evt_fatal_flags :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> $countones(
      evt_fatal_hit
  ) == $past(
      fatal_found
  ));

endmodule

bind jx_ibm jx_ibm_sva u_sva (
    .clk            (clk),
    .rst            (rst),
    .sc_start       (sc_start),
    .sc_phase       (sc_phase),
    .sc_count       (sc_count),
    .cfg_age_limit  (cfg_age_limit),
    .free_valid     (free_valid),
    .free_take      (free_take),
    .s_ibw_valid    (s_ibw_valid),
    .s_ibw_ready    (s_ibw_ready),
    .s_ibw_cell     (s_ibw_cell),
    .s_ibw_word     (s_ibw_word),
    .s_ibw_data     (s_ibw_data),
    .enq_valid      (enq_valid),
    .enq_fcn        (enq_fcn),
    .enq_fanout     (enq_fanout),
    .count          (count),
    .sel_enq_valid  (sel_enq_valid),
    .queue_aged     (queue_aged),
    .dq_valid       (dq_valid),
    .dq_queue       (dq_queue),
    .rd_word_valid  (rd_word_valid),
    .rd_word_poison (rd_word_poison),
    .qcount_reg     (qcount_reg),
    .deq_step       (deq_step),
    .readout        (readout),
    .alloc_queue_reg(alloc_queue_reg),
    .copy_class_reg (copy_class_reg),
    .bank_read      (bank_read),
    .bank_write     (bank_write),
    .ring_count_reg (ring_count_reg),
    .push_a         (push_a),
    .push_b         (push_b),
    .ring_fetch     (ring_fetch),
    .fetch_valid_reg(fetch_valid_reg),
    .init_reg       (init_reg),
    .pop            (pop),
    .free_valid_reg (free_valid_reg),
    .deq_read       (deq_read),
    .link_hit       (link_hit),
    .enq_valid_reg  (enq_valid_reg),
    .enq_queue_reg  (enq_queue_reg),
    .word_due       (word_due),
    .data_corr      (data_corr),
    .data_uncorr    (data_uncorr),
    .desc_corr      (desc_corr),
    .desc_uncorr    (desc_uncorr),
    .copy_corr      (copy_corr),
    .copy_uncorr    (copy_uncorr),
    .link_used      (link_used),
    .link_corr      (link_corr),
    .link_uncorr    (link_uncorr),
    .ring_corr      (ring_corr),
    .ring_uncorr    (ring_uncorr),
    .evt_corr_hit   (evt_corr_hit),
    .evt_uncorr_hit (evt_uncorr_hit),
    .evt_fatal_hit  (evt_fatal_hit)
);
