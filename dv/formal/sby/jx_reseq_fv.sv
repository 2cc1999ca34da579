// ============================================================================
// jx_reseq_fv.sv : formal wrapper of the output resequencer
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_reseq_fv (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 stretch,
    input wire [                         15:0] cfg_loss_timeout,
    input wire                                 in_valid,
    input wire [             `JX_PORT_W-1:0]   in_src,
    input wire                                 in_class,
    input wire [          `JX_NUM_PORTS-1:0]   mb_dl_valid,
    input wire [`JX_NUM_PORTS*`JX_PORT_W-1:0]  mb_dl_input,
    input wire [          `JX_NUM_PORTS-1:0]   mb_dl_class,
    input wire [ `JX_NUM_PORTS*`JX_SEQ_W-1:0]  mb_dl_seq,
    input wire [          `JX_NUM_PORTS-1:0]   mb_dl_anon,
    input wire [          `JX_NUM_PORTS-1:0]   mb_dl_word_valid,
    input wire [`JX_NUM_PORTS*`JX_WORD_W-1:0]  mb_dl_word,
    input wire [          `JX_NUM_PORTS-1:0]   mb_dl_word_kill,
    input wire [          `JX_NUM_PORTS-1:0]   mb_cp_valid,
    input wire [          `JX_NUM_PORTS-1:0]   mb_cp_class,
    input wire [          `JX_NUM_PORTS-1:0]   head_ahead,
    input wire [          `JX_NUM_PORTS-1:0]   head_known,
    input wire [`JX_NUM_PORTS*`JX_STAMP_W-1:0] head_stamp,
    input wire [`JX_NUM_PORTS*`JX_EPOCH_AGE_W-1:0] head_age,
    input wire                                 eg_req,
    input wire                                 eg_req_class,
    input wire [          `JX_INJ_OB_ARRAYS-1:0] inj_arm,
    input wire [`JX_INJ_PATTERN_W-1:0] inj_pattern
);

  localparam integer NP = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer SW = `JX_SEQ_W;
  localparam integer CELLS = `JX_CELLS;
  localparam integer CW = `JX_CELL_W;
  localparam integer PAIRS = 2 * NP;
  localparam integer PAIR_W = PW + 1;
  localparam integer CREDIT_W = 8;
  localparam integer RETURN_DELAY = 6;
  localparam integer WAIT_W = 6;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST = 3'd5;
  localparam integer STW = `JX_STAMP_W;
  localparam integer EPOCH_W = `JX_EPOCH_W;

  // Release bound of an in-order held copy, in cycles
  localparam [WAIT_W-1:0] RELEASE_BOUND = 6'd12;

  // --------------------------------------------------------------------------
  // Reset at the start and the SC phase walk
  // --------------------------------------------------------------------------
  wire                   first;
  wire [`JX_PHASE_W-1:0] phase;
  wire                   sc_start;
  wire [`JX_PHASE_W-1:0] phase_next;
  wire                   second_next;

  jx_fv_phase #(
      .START_IN_RESET(1)
  ) u_phase (
      .clk        (clk),
      .rst        (rst),
      .stretch    (stretch),
      .first      (first),
      .phase      (phase),
      .sc_start   (sc_start),
      .phase_next (phase_next),
      .second_next(second_next)
  );

  wire                  bc_valid;
  wire [        PW-1:0] bc_input;
  wire                  bc_class;
  wire [        SW-1:0] bc_expected;
  wire                  cr_valid;
  wire                  cr_class;
  wire [           1:0] eg_avail;
  wire                  eg_word_valid;
  wire [`JX_DATA_W-1:0] eg_word;
  wire                  eg_word_bad;
  wire                  evt_kill;
  wire                  evt_loss;
  wire                  evt_late;
  wire                  evt_ecc_corr;
  wire                  evt_ecc_uncorr;
  wire                  evt_fatal;
  wire                  evt_list_broken;
  wire [     2*STW-1:0] order_count;
  wire [           1:0] order_tick;

  jx_output u_dut (
      .clk             (clk),
      .rst             (rst),
      .sc_phase_next   (phase_next),
      .sc_second_next  (second_next),
      .cfg_loss_timeout(cfg_loss_timeout),
      .in_valid        (in_valid),
      .in_src          (in_src),
      .in_class        (in_class),
      .mb_dl_valid     (mb_dl_valid),
      .mb_dl_input     (mb_dl_input),
      .mb_dl_class     (mb_dl_class),
      .mb_dl_seq       (mb_dl_seq),
      .mb_dl_anon      (mb_dl_anon),
      .mb_dl_word_valid(mb_dl_word_valid),
      .mb_dl_word      (mb_dl_word),
      .mb_dl_word_kill (mb_dl_word_kill),
      .bc_valid        (bc_valid),
      .bc_input        (bc_input),
      .bc_class        (bc_class),
      .bc_expected     (bc_expected),
      .mb_cp_valid     (mb_cp_valid),
      .mb_cp_class     (mb_cp_class),
      .head_ahead      (head_ahead),
      .head_known      (head_known),
      .head_stamp      (head_stamp),
      .head_age        (head_age),
      .order_count     (order_count),
      .order_tick      (order_tick),
      .cr_valid        (cr_valid),
      .cr_class        (cr_class),
      .eg_avail        (eg_avail),
      .eg_req          (eg_req),
      .eg_req_class    (eg_req_class),
      .eg_word_valid   (eg_word_valid),
      .eg_word         (eg_word),
      .eg_word_bad     (eg_word_bad),
      .inj_arm      (inj_arm),
      .inj_pattern      (inj_pattern),
      .evt_kill        (evt_kill),
      .evt_loss        (evt_loss),
      .evt_late        (evt_late),
      .evt_ecc_corr    (evt_ecc_corr),
      .evt_ecc_uncorr  (evt_ecc_uncorr),
      .evt_fatal       (evt_fatal),
      .evt_list_broken (evt_list_broken)
  );

  // --------------------------------------------------------------------------
  // Interface contract
  // --------------------------------------------------------------------------
  wire live = !first && !rst;

  // The match is held for the delivery SC
  reg          in_valid_reg;
  reg [PW-1:0] in_src_reg;
  reg          in_class_reg;
  always @(posedge clk) begin
    in_valid_reg <= in_valid;
    in_src_reg   <= in_src;
    in_class_reg <= in_class;
  end
  always @(*) begin
    if (live && !sc_start) begin
      assume (in_valid == in_valid_reg);
      if (in_valid) assume (in_src == in_src_reg && in_class == in_class_reg);
    end
  end

  // A copy arrives only on a credit. A returned credit is usable six cycles
  // later at the earliest, because the matcher takes returns of one SC into
  // the match of the next, which is delivered an SC later again.
  reg [RETURN_DELAY-1:0] return_pipe_reg;
  reg [    CREDIT_W-1:0] credit_reg;
  always @(posedge clk) begin
    if (rst) begin
      return_pipe_reg <= {RETURN_DELAY{1'b0}};
      credit_reg      <= CELLS;
    end else begin
      return_pipe_reg <= {return_pipe_reg[RETURN_DELAY-2:0], cr_valid};
      credit_reg <= credit_reg + return_pipe_reg[RETURN_DELAY-1] - (sc_start && in_valid);
    end
  end
  always @(*) if (live && sc_start && in_valid) assume (credit_reg != {CREDIT_W{1'b0}});

  // The output buffer has no descriptor array, and link and free-list
  // injections flip one bit, so the lists stay sound
  wire list_armed = u_dut.inj_armed_reg[`JX_INJ_LINK] || u_dut.inj_armed_reg[`JX_INJ_FREE] ||
      inj_arm[`JX_INJ_LINK] || inj_arm[`JX_INJ_FREE];
  always @(*) begin
    assume (!inj_arm[`JX_INJ_DESC]);
    if (list_armed) assume ((inj_pattern & (inj_pattern - 1'b1)) == {`JX_INJ_PATTERN_W{1'b0}});
  end

  // A sequence number is delivered once, so an arrival never matches a
  // number that is still held
  wire [PAIR_W-1:0] arrival_pair = {in_class, mb_dl_input[in_src*PW+:PW]};
  wire [SW-1:0] arrival_seq = mb_dl_seq[in_src*SW+:SW];
  wire arrival = live && in_valid && phase == 3'd1 && mb_dl_valid[in_src] && !mb_dl_anon[in_src];
  genvar gt;
  generate
    for (gt = 0; gt < CELLS; gt = gt + 1) begin : g_unique
      always @(*) begin
        if (arrival && u_dut.tag_valid_reg[gt] && u_dut.tag_pair_reg[gt] == arrival_pair)
          assume (u_dut.tag_seq_reg[gt] != arrival_seq);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Order and single release
  // --------------------------------------------------------------------------
  wire          file_append = u_dut.file_append;
  wire          release_fire = u_dut.release_fire;
  wire [PAIR_W-1:0] file_pair = u_dut.arr_pair;
  wire [SW-1:0] file_seq = u_dut.desc_seq_reg;
  wire [PAIR_W-1:0] chain_pair = u_dut.s2_pair_reg;
  wire [SW-1:0] chain_seq = u_dut.s2_seq_reg;
  wire [CW-1:0] chain_slot = u_dut.release_slot;
  wire [CELLS-1:0] chain_hit = u_dut.s2_hit_reg;

  always @(*) begin
    if (live) begin
      // an in-order copy leaves with the expected number
      if (file_append) assert (file_seq == u_dut.expected_reg[file_pair]);
      // a release takes exactly one held copy, the one with the expected number
      if (release_fire) begin
        assert ((chain_hit & (chain_hit - 1'b1)) == {CELLS{1'b0}});
        assert (u_dut.tag_valid_reg[chain_slot]);
        assert (u_dut.tag_pair_reg[chain_slot] == chain_pair);
        assert (u_dut.tag_seq_reg[chain_slot] == chain_seq);
        assert (chain_seq == u_dut.expected_reg[chain_pair]);
      end
      // an arrival and a release never step one pair in the same cycle
      if (file_append && release_fire) assert (file_pair != chain_pair);
    end
  end

  // --------------------------------------------------------------------------
  // Slot allocation
  // --------------------------------------------------------------------------
  // An arrival is never given the slot of a held tag. The bounded run checks
  // it. The inductive run assumes it, because the output buffer's own slot
  // bookkeeping is not part of that proof.
  wire file_hold = u_dut.file_hold;
  wire [CW-1:0] slot_cur = u_dut.slot_cur_reg;
`ifdef JX_FV_INDUCTION
  always @(*) if (live && file_hold) assume (!u_dut.tag_valid_reg[slot_cur]);
`else
  always @(*) if (live && file_hold) assert (!u_dut.tag_valid_reg[slot_cur]);
`endif

  // --------------------------------------------------------------------------
  // One held tag, chosen freely, stands for every tag
  // --------------------------------------------------------------------------
  (* anyconst *) wire [CW-1:0] watch;
  wire [PAIR_W-1:0] watch_pair = u_dut.tag_pair_reg[watch];
  wire [SW-1:0] watch_seq = u_dut.tag_seq_reg[watch];
  wire watch_valid = u_dut.tag_valid_reg[watch];
  wire [SW-1:0] watch_ahead = watch_seq - u_dut.expected_reg[watch_pair];
  wire watch_ready = watch_valid && watch_ahead == {SW{1'b0}};
  wire watch_searched = u_dut.pend_reg[watch_pair] ||
      (u_dut.s1_valid_reg && u_dut.s1_pair_reg == watch_pair && u_dut.s1_seq_reg == watch_seq) ||
      (u_dut.s2_valid_reg && u_dut.s2_hit_reg[watch]);
  reg [WAIT_W-1:0] wait_reg;

  always @(posedge clk) begin
    if (rst || !watch_ready) wait_reg <= {WAIT_W{1'b0}};
    else if (wait_reg != {WAIT_W{1'b1}}) wait_reg <= wait_reg + 1'b1;
  end

  always @(*) begin
    if (live && watch_valid) begin
      // a held copy is never behind its expected number
      assert (!watch_ahead[SW-1]);
      // an in-order held copy is being searched for, and leaves in time
      if (watch_ready) begin
        assert (watch_searched);
`ifndef JX_FV_INDUCTION
        assert (wait_reg < RELEASE_BOUND);
`endif
      end
    end
  end

  // --------------------------------------------------------------------------
  // Class counts and epoch ticks
  // --------------------------------------------------------------------------
  // A class count steps by one in phase 1 of an SC in which a middle buffer
  // takes a copy of the class for this output, so the new count shows from
  // phase 2. The tick leaves in that phase 2 when the new count starts an
  // epoch, and the output applies it in phase 3.
  reg             live_reg;
  reg [      1:0] class_sc_reg;
  reg [2*STW-1:0] count_reg;
  reg [      1:0] tick_reg;

  always @(posedge clk) begin
    live_reg  <= live;
    count_reg <= order_count;
    tick_reg  <= order_tick;
    if (sc_start) class_sc_reg <= {|(mb_cp_valid & mb_cp_class), |(mb_cp_valid & ~mb_cp_class)};
  end

  genvar gc;
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_class
      wire [STW-1:0] count = order_count[gc*STW+:STW];
      wire [STW-1:0] count_prev = count_reg[gc*STW+:STW];
      wire step = (phase == 3'd2) && class_sc_reg[gc];
      always @(*) begin
        if (live && !live_reg) begin
          assert (count == {STW{1'b0}});
          assert (!order_tick[gc]);
        end
        if (live && live_reg) begin
          assert (count == count_prev + step);
          assert (order_tick[gc] == (step && count[EPOCH_W-1:0] == {EPOCH_W{1'b0}}));
          assert (u_dut.u_loss.age_tick_reg[gc] == tick_reg[gc]);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // ECC events
  // --------------------------------------------------------------------------
  // Every check gives exactly one event, two cycles later
  wire found_corr = (u_dut.rd_pipe_valid_reg && u_dut.rd_corr) || u_dut.list_corr;
  wire found_uncorr = (u_dut.rd_pipe_valid_reg && u_dut.rd_uncorr) || u_dut.list_uncorr;
  wire found_broken = (u_dut.alloc && !u_dut.alloc_ready) || (eg_req && !u_dut.pop_en);
  reg [1:0] corr_pipe_reg;
  reg [1:0] uncorr_pipe_reg;
  reg [1:0] fatal_pipe_reg;
  reg [1:0] broken_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      corr_pipe_reg   <= 2'b00;
      uncorr_pipe_reg <= 2'b00;
      fatal_pipe_reg  <= 2'b00;
      broken_pipe_reg <= 2'b00;
    end else begin
      corr_pipe_reg   <= {corr_pipe_reg[0], found_corr};
      uncorr_pipe_reg <= {uncorr_pipe_reg[0], found_uncorr};
      fatal_pipe_reg  <= {fatal_pipe_reg[0], u_dut.list_uncorr || found_broken};
      broken_pipe_reg <= {broken_pipe_reg[0], found_broken};
    end
  end

  always @(*) begin
    if (live) begin
      assert (!(u_dut.rd_pipe_valid_reg && (u_dut.list_corr || u_dut.list_uncorr)));
      assert (evt_ecc_corr == corr_pipe_reg[1]);
      assert (evt_ecc_uncorr == uncorr_pipe_reg[1]);
      assert (evt_fatal == fatal_pipe_reg[1]);
      assert (evt_list_broken == broken_pipe_reg[1]);
    end
  end

  // --------------------------------------------------------------------------
  // Inductive invariants
  // --------------------------------------------------------------------------
`ifdef JX_FV_INDUCTION
  // Release engine
  wire s1_valid = u_dut.s1_valid_reg;
  wire s2_valid = u_dut.s2_valid_reg;
  wire [PAIR_W-1:0] s1_pair = u_dut.s1_pair_reg;
  wire [SW-1:0] s1_seq = u_dut.s1_seq_reg;
  wire [SW-1:0] s1_expected = u_dut.expected_reg[s1_pair];
  wire [SW-1:0] s2_expected = u_dut.expected_reg[chain_pair];
  wire chain_any = |chain_hit;

  always @(*) begin
    if (live) begin
      if (s2_valid) begin
        assert (s1_valid);
        assert (s1_pair == chain_pair);
        assert (s1_seq == chain_seq + 1'b1);
        if (chain_any) assert (chain_seq == s2_expected);
        else if (chain_seq != s2_expected) assert (u_dut.pend_reg[chain_pair]);
      end else if (s1_valid) begin
        assert (s1_seq == s1_expected || s1_seq == s1_expected - 1'b1);
        if (s1_seq != s1_expected) assert (u_dut.pend_reg[s1_pair]);
      end
    end
  end

  // An arrival between its descriptor and its filing matches no held tag
  wire filing = live && in_valid && phase >= 3'd2 && phase <= PHASE_LAST &&
      !u_dut.desc_anon_reg;
  wire [SW-1:0] file_diff = file_seq - u_dut.expected_reg[file_pair];
  always @(*) begin
    if (live && in_valid && phase == PHASE_LAST) begin
      assert (u_dut.sort_inorder_reg == (file_diff == {SW{1'b0}}));
      assert (u_dut.sort_late_reg == file_diff[SW-1]);
    end
  end

  // Every held tag
  genvar gh, gk;
  generate
    for (gh = 0; gh < CELLS; gh = gh + 1) begin : g_held
      wire valid = u_dut.tag_valid_reg[gh];
      wire [PAIR_W-1:0] pair = u_dut.tag_pair_reg[gh];
      wire [SW-1:0] seq = u_dut.tag_seq_reg[gh];
      wire [SW-1:0] ahead = seq - u_dut.expected_reg[pair];
      wire ready = valid && ahead == {SW{1'b0}};
      wire searched = u_dut.pend_reg[pair] ||
          (s1_valid && s1_pair == pair && s1_seq == seq) || (s2_valid && chain_hit[gh]);

      always @(*) begin
        if (live) begin
          // a held copy is never behind its expected number
          if (valid) assert (!ahead[SW-1]);
          // an in-order held copy is being searched for
          if (ready) assert (searched);
          if (s2_valid && chain_hit[gh]) assert (valid && pair == chain_pair && seq == chain_seq);
          if (filing && valid && pair == file_pair) assert (seq != file_seq);
        end
      end

      // no two held tags carry one number
      for (gk = gh + 1; gk < CELLS; gk = gk + 1) begin : g_pair
        always @(*) begin
          if (live && valid && u_dut.tag_valid_reg[gk] && pair == u_dut.tag_pair_reg[gk])
            assert (seq != u_dut.tag_seq_reg[gk]);
        end
      end
    end
  endgenerate

`endif

endmodule
