// ============================================================================
// jx_mid_buf_fv.sv : formal wrapper of the middle buffer
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_mid_buf_fv (
    input wire                                 clk,
    input wire                                 rst,
    input wire                                 stretch,
    input wire                                 cp_valid,
    input wire [             `JX_PORT_W-1:0]   cp_output,
    input wire                                 cp_class,
    input wire [             `JX_PORT_W-1:0]   cp_input,
    input wire [              `JX_SEQ_W-1:0]   cp_seq,
    input wire                                 cp_word_valid,
    input wire [             `JX_WORD_W-1:0]   cp_word,
    input wire                                 cp_word_poison,
    input wire                                 gnt_valid,
    input wire [             `JX_PORT_W-1:0]   gnt_output,
    input wire                                 gnt_class,
    input wire [          `JX_NUM_PORTS-1:0]   bc_valid,
    input wire [`JX_NUM_PORTS*`JX_PORT_W-1:0]  bc_input,
    input wire [          `JX_NUM_PORTS-1:0]   bc_class,
    input wire [ `JX_NUM_PORTS*`JX_SEQ_W-1:0]  bc_expected,
    input wire [`JX_INJ_MB_ARRAYS-1:0] inj_arm,
    input wire [`JX_INJ_PATTERN_W-1:0] inj_pattern,
    input wire [`JX_NUM_QUEUES*`JX_STAMP_W-1:0] order_count,
    input wire [         `JX_NUM_QUEUES-1:0]   order_tick,
    input wire [             `JX_CELL_W-1:0]   watch_cell
);

  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer CELLS = `JX_CELLS;
  localparam integer CW = `JX_CELL_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer LINK_W = CW + 5;
  localparam integer TW = CNT_W;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST = 3'd5;
  localparam integer NP = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer STW = `JX_STAMP_W;
  localparam integer AW = `JX_EPOCH_AGE_W;
  localparam integer EPOCH_W = `JX_EPOCH_W;
  localparam integer EW = STW - EPOCH_W;
  localparam [AW-1:0] AGE_OLD = {AW{1'b1}};
  localparam [AW-1:0] AGED_AGE = `JX_AGED_AGE;
  localparam [AW-1:0] HOLD_AGE = `JX_HOLD_AGE;

  // Ghost cell states
  localparam [1:0] ST_FRESH = 2'd0;
  localparam [1:0] ST_RING = 2'd1;
  localparam [1:0] ST_ALLOC = 2'd2;
  localparam [1:0] ST_QUEUED = 2'd3;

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

  wire                  dl_valid;
  wire [`JX_PORT_W-1:0] dl_input;
  wire                  dl_class;
  wire [ `JX_SEQ_W-1:0] dl_seq;
  wire                  dl_anon;
  wire                  dl_word_valid;
  wire [`JX_WORD_W-1:0] dl_word;
  wire                  dl_word_kill;
  wire [        NQ-1:0] reserve_ok;
  wire [        NQ-1:0] head_aged;
  wire [        NQ-1:0] head_hold;
  wire [`JX_NUM_PORTS-1:0] head_ahead;
  wire [           NP-1:0] head_known;
  wire [       NP*STW-1:0] head_stamp;
  wire [        NP*AW-1:0] head_age;
  wire [     CNT_W-1:0] occupancy;
  wire [`JX_MB_CORR_CHECKS-1:0]   evt_corr_hit;
  wire [`JX_MB_UNCORR_CHECKS-1:0] evt_uncorr_hit;
  wire                  evt_fatal;

  jx_mid_buf u_dut (
      .clk           (clk),
      .rst           (rst),
      .sc_phase_next (phase_next),
      .sc_second_next(second_next),
      .cp_valid      (cp_valid),
      .cp_output     (cp_output),
      .cp_class      (cp_class),
      .cp_input      (cp_input),
      .cp_seq        (cp_seq),
      .cp_word_valid (cp_word_valid),
      .cp_word       (cp_word),
      .cp_word_poison(cp_word_poison),
      .gnt_valid     (gnt_valid),
      .gnt_output    (gnt_output),
      .gnt_class     (gnt_class),
      .dl_valid      (dl_valid),
      .dl_input      (dl_input),
      .dl_class      (dl_class),
      .dl_seq        (dl_seq),
      .dl_anon       (dl_anon),
      .dl_word_valid (dl_word_valid),
      .dl_word       (dl_word),
      .dl_word_kill  (dl_word_kill),
      .bc_valid      (bc_valid),
      .bc_input      (bc_input),
      .bc_class      (bc_class),
      .bc_expected   (bc_expected),
      .reserve_ok    (reserve_ok),
      .head_aged     (head_aged),
      .head_hold     (head_hold),
      .head_ahead    (head_ahead),
      .head_known    (head_known),
      .head_stamp    (head_stamp),
      .head_age      (head_age),
      .occupancy     (occupancy),
      .order_count   (order_count),
      .order_tick    (order_tick),
      .inj_arm    (inj_arm),
      .inj_pattern    (inj_pattern),
      .evt_corr_hit  (evt_corr_hit),
      .evt_uncorr_hit(evt_uncorr_hit),
      .evt_fatal     (evt_fatal)
  );

  // --------------------------------------------------------------------------
  // Interface contract
  // --------------------------------------------------------------------------
  wire [QW-1:0] cp_voq = {cp_class, cp_output};
  wire [QW-1:0] gnt_voq = {gnt_class, gnt_output};

  // The allocator and the matcher hold a copy and a grant for the whole SC
  reg          cp_valid_reg;
  reg [QW-1:0] cp_voq_reg;
  reg          gnt_valid_reg;
  reg [QW-1:0] gnt_voq_reg;
  always @(posedge clk) begin
    cp_valid_reg  <= cp_valid;
    cp_voq_reg    <= cp_voq;
    gnt_valid_reg <= gnt_valid;
    gnt_voq_reg   <= gnt_voq;
  end
  always @(*) begin
    if (!first && !rst && !sc_start) begin
      assume (cp_valid == cp_valid_reg);
      assume (gnt_valid == gnt_valid_reg);
      if (cp_valid) assume (cp_voq == cp_voq_reg);
      if (gnt_valid) assume (gnt_voq == gnt_voq_reg);
    end
  end

  // A copy comes only to a buffer with a free cell, and a grant names a VOQ
  // that held a copy before this SC. Both are counted at the ports.
  reg [TW-1:0] port_count_reg[0:NQ-1];
  integer pq;
  always @(posedge clk) begin
    for (pq = 0; pq < NQ; pq = pq + 1) begin
      if (rst) port_count_reg[pq] <= {TW{1'b0}};
      else if (sc_start)
        port_count_reg[pq] <= port_count_reg[pq] + (cp_valid && cp_voq == pq) -
            (gnt_valid && gnt_voq == pq);
    end
  end
  always @(*) begin
    if (sc_start && cp_valid) assume (occupancy < CELLS);
    if (sc_start && gnt_valid) assume (port_count_reg[gnt_voq] != {TW{1'b0}});
  end

  // --------------------------------------------------------------------------
  // Codewords of every cell number
  // --------------------------------------------------------------------------
  wire [LINK_W-1:0] code_of[0:CELLS-1];
  genvar gc;
  generate
    for (gc = 0; gc < CELLS; gc = gc + 1) begin : g_code
      localparam [CW-1:0] CELL = gc;
      wire [LINK_W-CW-1:0] check;
      jx_secded_enc #(
          .DATA_W(CW)
      ) u_enc (
          .data_in  (CELL),
          .check_out(check)
      );
      assign code_of[gc] = {check, CELL};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Unit events
  // --------------------------------------------------------------------------
  wire          alloc_event = sc_start && cp_valid;
  wire [CW-1:0] alloc_cell = u_dut.alloc_from_fresh ? u_dut.fresh_reg[CW-1:0] :
      u_dut.u_free_ram.mem[u_dut.free_rd_ptr_reg][CW-1:0];
  wire          read_event = sc_start && gnt_valid;
  wire [CW-1:0] read_cell = u_dut.head_ptr_reg[gnt_voq];
  wire          unlink_event = (phase == 3'd4) && u_dut.rd_active_reg;
  wire [CW-1:0] unlink_cell = u_dut.rd_cell_reg;
  wire [QW-1:0] unlink_voq = u_dut.rd_voq_reg;
  wire          link_event = (phase == PHASE_LAST) && cp_valid;

  // --------------------------------------------------------------------------
  // Ghost owner of every cell
  // --------------------------------------------------------------------------
  // A queued cell carries its VOQ and a ticket, the VOQ enqueue count when it
  // was linked. A ring cell carries its free-ring position.
  wire [1:0] own_state[0:CELLS-1];
  wire [CW-1:0] own_pos[0:CELLS-1];
  wire [QW-1:0] own_voq[0:CELLS-1];
  wire [TW-1:0] own_tkt[0:CELLS-1];
  wire [TW-1:0] enq_count[0:NQ-1];
  wire [TW-1:0] deq_count[0:NQ-1];
  reg [CW-1:0] taken_cell_reg;

  always @(posedge clk) begin
    if (alloc_event) taken_cell_reg <= alloc_cell;
  end

  // Enqueue and dequeue counts per VOQ
  genvar gv;
  generate
    for (gv = 0; gv < NQ; gv = gv + 1) begin : g_count
      reg [TW-1:0] enq_count_reg;
      reg [TW-1:0] deq_count_reg;
      always @(posedge clk) begin
        if (rst) begin
          enq_count_reg <= {TW{1'b0}};
          deq_count_reg <= {TW{1'b0}};
        end else begin
          if (link_event && cp_voq == gv) enq_count_reg <= enq_count_reg + 1'b1;
          if (unlink_event && unlink_voq == gv) deq_count_reg <= deq_count_reg + 1'b1;
        end
      end
      assign enq_count[gv] = enq_count_reg;
      assign deq_count[gv] = deq_count_reg;
    end
  endgenerate

  genvar go;
  generate
    for (go = 0; go < CELLS; go = go + 1) begin : g_own
      reg [1:0] state_reg;
      reg [CW-1:0] pos_reg;
      reg [QW-1:0] voq_reg;
      reg [TW-1:0] tkt_reg;
      always @(posedge clk) begin
        if (rst) begin
          state_reg <= ST_FRESH;
        end else begin
          if (alloc_event && alloc_cell == go) state_reg <= ST_ALLOC;
          if (link_event && taken_cell_reg == go) begin
            state_reg <= ST_QUEUED;
            voq_reg   <= cp_voq;
            tkt_reg   <= enq_count[cp_voq];
          end
          if (unlink_event && unlink_cell == go) begin
            state_reg <= ST_RING;
            pos_reg   <= u_dut.free_wr_ptr_reg;
          end
        end
      end
      assign own_state[go] = state_reg;
      assign own_pos[go]   = pos_reg;
      assign own_voq[go]   = voq_reg;
      assign own_tkt[go]   = tkt_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Properties at the events
  // --------------------------------------------------------------------------
  wire live = !first && !rst;
  wire [1:0] alloc_state = own_state[alloc_cell];
  wire [1:0] read_state = own_state[read_cell];
  wire [1:0] unlink_state = own_state[unlink_cell];
  wire [CW-1:0] next_cell = u_dut.next_cell_reg;

  always @(*) begin
    if (live) begin
      // an allocated cell is free, so it is never held twice
      if (alloc_event) assert (alloc_state == ST_FRESH || alloc_state == ST_RING);
      if (alloc_event && !u_dut.alloc_from_fresh)
        assert (own_pos[alloc_cell] == u_dut.free_rd_ptr_reg);
      // a grant reads the oldest copy of its VOQ
      if (read_event) begin
        assert (read_state == ST_QUEUED);
        assert (own_voq[read_cell] == gnt_voq);
        assert (own_tkt[read_cell] == deq_count[gnt_voq]);
      end
      // the cell read is the one returned to the free ring
      if (unlink_event) begin
        assert (unlink_state == ST_QUEUED);
        assert (own_voq[unlink_cell] == unlink_voq);
        assert (own_tkt[unlink_cell] == deq_count[unlink_voq]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Class counts and ticks of the outputs
  // --------------------------------------------------------------------------
  // Both are free inputs, driven as the outputs drive them. A count steps by
  // one into phase 2 of an SC in which some buffer takes a copy of its VOQ,
  // and always when this buffer does, and holds otherwise. Its tick falls in
  // that phase 2, exactly when the new count starts an epoch. A count may
  // start from any value after a reset.
  reg [NQ*STW-1:0] count_reg;
  reg [    NQ-1:0] tick_reg;
  reg              rst_reg;

  always @(posedge clk) begin
    rst_reg   <= rst;
    count_reg <= order_count;
    tick_reg  <= rst ? {NQ{1'b0}} : order_tick;
  end

  genvar gt;
  generate
    for (gt = 0; gt < NQ; gt = gt + 1) begin : g_order
      wire [STW-1:0] count = order_count[gt*STW+:STW];
      wire [STW-1:0] count_prev = count_reg[gt*STW+:STW];
      wire stepped = (count == count_prev + 1'b1);
      always @(*) begin
        if (!first && !rst && !rst_reg) begin
          if (phase == 3'd2) assume (count == count_prev || stepped);
          else assume (count == count_prev);
          if (phase == 3'd2 && cp_valid && cp_voq == gt) assume (stepped);
          assume (order_tick[gt] == (phase == 3'd2 && stepped &&
                                     count[EPOCH_W-1:0] == {EPOCH_W{1'b0}}));
        end else if (!first && !rst) begin
          assume (!order_tick[gt]);
        end
      end
    end
  endgenerate

  // The buffer applies every tick in phase 3 and stamps its copy with the
  // class count of the copy's VOQ
  always @(*) begin
    if (live) begin
      assert (u_dut.age_tick_reg == tick_reg);
      if (u_dut.age_tick_reg != {NQ{1'b0}}) assert (phase == 3'd3);
      if (cp_valid && (phase == 3'd4 || phase == PHASE_LAST))
        assert (u_dut.cp_stamp_reg == order_count[cp_voq*STW+:STW]);
    end
  end

  // --------------------------------------------------------------------------
  // One watched cell through the list RAMs
  // --------------------------------------------------------------------------
  // The solver picks the cell. Its descriptor, input copy and link are
  // recorded when it is linked, with the injections that hit those entries.
  reg [CW-1:0] watch_cell_reg;
  reg [`JX_SEQ_W-1:0] watch_seq_reg;
  reg [`JX_PORT_W-1:0] watch_input_reg;
  reg watch_desc_hit_reg;
  reg watch_copy_hit_reg;
  reg watch_link_hit_reg;
  reg [STW-1:0] watch_stamp_reg;

  always @(posedge clk) begin
    watch_cell_reg <= watch_cell;
    if (link_event && taken_cell_reg == watch_cell) begin
      watch_seq_reg      <= cp_seq;
      watch_input_reg    <= cp_input;
      watch_stamp_reg    <= order_count[cp_voq*STW+:STW];
      watch_desc_hit_reg <= u_dut.inj_armed_reg[`JX_INJ_DESC] && u_dut.link_write;
      watch_copy_hit_reg <= u_dut.inj_armed_reg[`JX_INJ_COPY] && u_dut.link_write;
      watch_link_hit_reg <= 1'b0;
    end
    if (u_dut.link_write && u_dut.tail_ptr_reg[cp_voq] == watch_cell)
      watch_link_hit_reg <= u_dut.inj_armed_reg[`JX_INJ_LINK];
  end

  always @(*) begin
    if (!first) assume (watch_cell == watch_cell_reg);
  end

  wire watch_next = own_state[watch_cell] == ST_QUEUED && own_voq[watch_cell] == unlink_voq &&
      own_tkt[watch_cell] == deq_count[unlink_voq] + 1'b1;

  always @(*) begin
    if (live && unlink_event && !u_dut.rd_last_reg) begin
      // a clean link of the watched cell leads to the next copy of its VOQ
      if (unlink_cell == watch_cell && !watch_link_hit_reg) begin
        assert (own_state[next_cell] == ST_QUEUED);
        assert (own_voq[next_cell] == unlink_voq);
        assert (own_tkt[next_cell] == deq_count[unlink_voq] + 1'b1);
      end
      // the next head takes the descriptor and input copy written with it
      if (next_cell == watch_cell && watch_next) begin
        if (!watch_desc_hit_reg) begin
          assert (!u_dut.desc_uncorr);
          assert (u_dut.desc_fixed[`JX_SEQ_W-1:0] == watch_seq_reg);
          assert (u_dut.desc_fixed[`JX_SEQ_W+:`JX_PORT_W] == watch_input_reg);
          assert (u_dut.desc_fixed[`JX_SEQ_W+`JX_PORT_W+1+:STW] == watch_stamp_reg);
        end
        if (!watch_copy_hit_reg) begin
          assert (!u_dut.input_uncorr);
          assert (u_dut.input_fixed == watch_input_reg);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write stamp and epoch age of the watched cell
  // --------------------------------------------------------------------------
  // The age of the watched cell counts the ticks of its VOQ since its link,
  // saturating
  wire [QW-1:0] watch_voq = own_voq[watch_cell];
  wire watch_queued = live && own_state[watch_cell] == ST_QUEUED;
  wire watch_head = watch_queued && u_dut.head_valid_reg[watch_voq] &&
      u_dut.head_ptr_reg[watch_voq] == watch_cell;
  wire watch_clean = watch_head && !watch_desc_hit_reg;
  reg [AW-1:0] watch_age_reg;

  always @(posedge clk) begin
    if (link_event && taken_cell_reg == watch_cell) watch_age_reg <= {AW{1'b0}};
    else if (tick_reg[watch_voq] && watch_age_reg != AGE_OLD) watch_age_reg <= watch_age_reg + 1'b1;
  end

  // The same age is the number of epochs from the stamp to the class count
  // of the VOQ. A tick of the current SC counts from the end of phase 3.
  wire [STW-1:0] watch_count = order_count[watch_voq*STW+:STW];
  wire watch_pending = (phase == 3'd2 && order_tick[watch_voq]) || (phase == 3'd3 && tick_reg[watch_voq]);
  wire [EW-1:0] watch_epochs = watch_count[STW-1:EPOCH_W] - watch_stamp_reg[STW-1:EPOCH_W] -
      {{(EW - 1) {1'b0}}, watch_pending};
  wire [AW-1:0] watch_epoch_age = (watch_epochs > AGE_OLD) ? AGE_OLD : watch_epochs[AW-1:0];
  wire [STW-1:0] head_stamp_now = u_dut.head_stamp_reg[watch_voq];
  wire [EW-1:0] head_epochs = watch_count[STW-1:EPOCH_W] - head_stamp_now[STW-1:EPOCH_W] -
      {{(EW - 1) {1'b0}}, watch_pending};
  wire [AW-1:0] head_epoch_age = (head_epochs > AGE_OLD) ? AGE_OLD : head_epochs[AW-1:0];

  always @(*) begin
    if (watch_queued) begin
      assert (u_dut.cell_age_reg[watch_cell] == watch_age_reg);
      assert (u_dut.cell_age_reg[watch_cell] == watch_epoch_age);
      assert (u_dut.cell_voq_reg[watch_cell] == watch_voq);
    end
    if (watch_head) assert (u_dut.head_age_reg[watch_voq] == watch_age_reg);
    if (watch_clean) begin
      assert (!u_dut.head_bad_reg[watch_voq]);
      assert (u_dut.head_stamp_reg[watch_voq] == watch_stamp_reg);
      assert (u_dut.head_age_reg[watch_voq] == head_epoch_age);
    end
  end

  // The watched head shows its age on the hold flag, and on the aged flag
  // outside the phases of its delivery
  wire watch_granted = gnt_valid && gnt_voq == watch_voq && phase >= 3'd1 && phase <= 3'd4;

  always @(*) begin
    if (watch_head) begin
      assert (head_hold[watch_voq] == (watch_age_reg >= HOLD_AGE));
      assert (head_aged[watch_voq] == (!watch_granted && watch_age_reg >= AGED_AGE));
    end
  end

  // The report of output o answers for VOQ (bc_class[o], o) as it was in the
  // cycle before, with the age after that cycle's tick
  reg [NP-1:0] report_watch_reg;
  reg [NP-1:0] report_empty_reg;
  reg [NP-1:0] report_valid_reg;
  reg report_live_reg;
  integer ro;
  always @(posedge clk) begin
    report_live_reg <= live;
    for (ro = 0; ro < NP; ro = ro + 1) begin
      report_watch_reg[ro] <= watch_clean && watch_voq == {bc_class[ro], ro[PW-1:0]};
      report_empty_reg[ro] <= !u_dut.head_valid_reg[{bc_class[ro], ro[PW-1:0]}];
      report_valid_reg[ro] <= bc_valid[ro];
    end
  end

  genvar gr;
  generate
    for (gr = 0; gr < NP; gr = gr + 1) begin : g_report
      always @(*) begin
        if (live && report_live_reg) begin
          if (!report_valid_reg[gr] || report_empty_reg[gr]) assert (!head_known[gr]);
          if (report_watch_reg[gr]) begin
            assert (head_known[gr] == report_valid_reg[gr]);
            assert (head_stamp[gr*STW+:STW] == watch_stamp_reg);
            assert (head_age[gr*AW+:AW] == watch_age_reg);
          end
          if (head_ahead[gr]) assert (head_known[gr]);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // List RAM reads
  // --------------------------------------------------------------------------
  // No entry is read in the cycle it is written, and every checked word was
  // read in the cycle before.
  reg free_read_reg;
  reg link_read_reg;
  reg entry_read_reg;
  always @(posedge clk) begin
    free_read_reg  <= u_dut.free_read;
    link_read_reg  <= u_dut.link_read;
    entry_read_reg <= u_dut.entry_read;
  end

  always @(*) begin
    if (live) begin
      assert (!(u_dut.free_read && u_dut.unlink &&
                u_dut.free_rd_ptr_reg == u_dut.free_wr_ptr_reg));
      assert (!(u_dut.link_read && u_dut.link_write &&
                u_dut.rd_cell_reg == u_dut.tail_ptr_reg[cp_voq]));
      assert (!(u_dut.entry_read && u_dut.link_in &&
                u_dut.next_cell_reg == u_dut.alloc_cell_reg));
      if (u_dut.alloc_check) assert (free_read_reg);
      if (u_dut.link_check) assert (link_read_reg);
      if (u_dut.desc_check) assert (entry_read_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Counts: nothing lost or duplicated
  // --------------------------------------------------------------------------
  // The inductive form leaves the sums out. They follow from its one-to-one
  // map of ring positions and cells, but a SAT solver cannot count its way
  // there, as in the pigeonhole problem.
`ifndef JX_FV_INDUCTION
  reg [CNT_W-1:0] ring_cells;
  reg [CNT_W-1:0] busy_cells;
  integer gk;
  always @(*) begin
    ring_cells = {CNT_W{1'b0}};
    busy_cells = {CNT_W{1'b0}};
    for (gk = 0; gk < CELLS; gk = gk + 1) begin
      ring_cells = ring_cells + (own_state[gk] == ST_RING);
      busy_cells = busy_cells + (own_state[gk] == ST_ALLOC || own_state[gk] == ST_QUEUED);
    end
  end

  always @(*) begin
    if (live) begin
      assert (ring_cells == u_dut.free_count_reg);
      assert (busy_cells == u_dut.occupancy_reg);
      assert (ring_cells + busy_cells + (CELLS - u_dut.fresh_reg) == CELLS);
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Inductive invariants
  // --------------------------------------------------------------------------
  // These tie the free ring, heads, tails and links to the ghost owners, so
  // that the properties above hold in every reachable state.
`ifdef JX_FV_INDUCTION
  wire [CNT_W-1:0] fresh = u_dut.fresh_reg;
  wire [CNT_W-1:0] free_count = u_dut.free_count_reg;
  wire [CW-1:0] free_rd = u_dut.free_rd_ptr_reg;
  wire phase_alloc = (phase >= 3'd1) && (phase <= PHASE_LAST);
  wire phase_read = (phase >= 3'd1) && (phase <= 3'd4);
  wire [TW-1:0] length[0:NQ-1];
  wire [TW-1:0] read_len = length[u_dut.rd_voq_reg];

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_voq
      wire [CW-1:0] head = u_dut.head_ptr_reg[gq];
      wire [CW-1:0] tail = u_dut.tail_ptr_reg[gq];
      assign length[gq] = enq_count[gq] - deq_count[gq];
      always @(*) begin
        if (live) begin
          assert (length[gq] <= CELLS);
          assert (u_dut.head_valid_reg[gq] == (length[gq] != {TW{1'b0}}));
          if (length[gq] != {TW{1'b0}}) begin
            assert (own_state[head] == ST_QUEUED);
            assert (own_voq[head] == gq);
            assert (own_tkt[head] == deq_count[gq]);
            assert (own_state[tail] == ST_QUEUED);
            assert (own_voq[tail] == gq);
            assert (own_tkt[tail] == enq_count[gq] - 1'b1);
          end
          // the port count runs ahead by the copy of this SC
          assert (port_count_reg[gq] == length[gq] +
              (phase_alloc && cp_valid && cp_voq == gq && phase != 3'd0) -
              (phase_read && gnt_valid && gnt_voq == gq && phase <= 3'd4));
        end
      end
    end
  endgenerate

  // Copy and delivery pipelines
  always @(*) begin
    if (live) begin
      assert (phase != 3'd7);
      assert (fresh <= CELLS);
      assert (free_count <= fresh);
      assert (u_dut.occupancy_reg == fresh - free_count);
      assert (u_dut.free_wr_ptr_reg == free_rd + free_count[CW-1:0]);
      if (phase == 3'd1 && cp_valid) begin
        if (u_dut.alloc_fresh_reg) assert (u_dut.alloc_fresh_cell_reg == taken_cell_reg);
        else assert (u_dut.free_rdata == code_of[taken_cell_reg]);
      end
      if (phase >= 3'd2 && phase <= PHASE_LAST && cp_valid)
        assert (u_dut.alloc_cell_reg == taken_cell_reg);
      assert (u_dut.rd_active_reg == (phase_read && gnt_valid));
      if (u_dut.rd_active_reg) begin
        assert (u_dut.rd_voq_reg == gnt_voq);
        assert (u_dut.rd_cell_reg == u_dut.head_ptr_reg[gnt_voq]);
        assert (read_len != {TW{1'b0}});
        assert (u_dut.rd_last_reg == (read_len == 1));
        if (phase == 3'd2 && !u_dut.rd_last_reg)
          assert (u_dut.link_rdata == u_dut.u_link_ram.mem[u_dut.rd_cell_reg]);
        if (phase >= 3'd3 && !u_dut.rd_last_reg)
          assert (u_dut.next_cell_reg == u_dut.u_link_ram.mem[u_dut.rd_cell_reg][CW-1:0]);
      end
    end
  end

  // Every cell against the free ring and the lists
  genvar ga, gb;
  generate
    for (ga = 0; ga < CELLS; ga = ga + 1) begin : g_cell
      localparam [CW-1:0] CELL = ga;
      wire [1:0] st = own_state[ga];
      wire [QW-1:0] voq = own_voq[ga];
      wire [TW-1:0] tkt = own_tkt[ga];
      wire [CW-1:0] pos = own_pos[ga];
      wire [CW-1:0] ring_off = pos - free_rd;
      wire [LINK_W-1:0] link = u_dut.u_link_ram.mem[ga];
      wire [CW-1:0] next = link[CW-1:0];
      wire is_tail = (tkt == enq_count[voq] - 1'b1);
      wire in_flight = phase_alloc && cp_valid && taken_cell_reg == CELL;

      // ring position p holds a ring cell at p
      wire [LINK_W-1:0] ring_word = u_dut.u_free_ram.mem[ga];
      wire [CW-1:0] ring_cell = ring_word[CW-1:0];
      wire [CW-1:0] slot_off = CELL - free_rd;

      always @(*) begin
        if (live) begin
          assert ((st == ST_FRESH) == ({1'b0, CELL} >= fresh));
          assert ((st == ST_ALLOC) == in_flight);
          if (st == ST_RING) begin
            assert (free_count == CELLS || ring_off < free_count[CW-1:0]);
            assert (u_dut.u_free_ram.mem[pos] == code_of[ga]);
          end
          if (free_count == CELLS || slot_off < free_count[CW-1:0]) begin
            assert (own_state[ring_cell] == ST_RING);
            assert (own_pos[ring_cell] == CELL);
          end
          if (st == ST_QUEUED) begin
            assert (tkt - deq_count[voq] < length[voq]);
            if (tkt == deq_count[voq]) assert (u_dut.head_ptr_reg[voq] == CELL);
            if (!is_tail) begin
              assert (link == code_of[next]);
              assert (own_state[next] == ST_QUEUED);
              assert (own_voq[next] == voq);
              assert (own_tkt[next] == tkt + 1'b1);
            end
          end
        end
      end

      // no two queued cells share a place
      for (gb = ga + 1; gb < CELLS; gb = gb + 1) begin : g_pair
        always @(*) begin
          if (live && st == ST_QUEUED && own_state[gb] == ST_QUEUED && voq == own_voq[gb])
            assert (tkt != own_tkt[gb]);
        end
      end
    end
  endgenerate

`endif

endmodule
