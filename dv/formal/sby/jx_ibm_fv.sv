// ============================================================================
// jx_ibm_fv.sv : formal wrapper of the input buffer manager
// ============================================================================

`include "jx_defs.vh"

module jx_ibm_fv (
    input wire                      clk,
    input wire                      rst,
    input wire                      stretch,
    input wire [`JX_SC_COUNT_W-1:0] sc_count,
    input wire [              11:0] cfg_age_limit,
    input wire                      free_take,
    input wire                      s_ibw_valid,
    input wire [    `JX_CELL_W-1:0] s_ibw_cell,
    input wire [`JX_WORD_IDX_W-1:0] s_ibw_word,
    input wire [    `JX_WORD_W-1:0] s_ibw_data,
    input wire                      enq_valid,
    input wire [    `JX_CELL_W-1:0] enq_cell,
    input wire                      enq_class,
    input wire [     `JX_FCN_W-1:0] enq_fcn,
    input wire [ `JX_NUM_PORTS-1:0] enq_fanout,
    input wire                      rel_valid,
    input wire [    `JX_CELL_W-1:0] rel_cell,
    input wire                      dq_valid,
    input wire [   `JX_QUEUE_W-1:0] dq_queue,
    input wire [`JX_INJ_IB_ARRAYS-1:0] inj_arm,
    input wire [`JX_INJ_PATTERN_W-1:0] inj_pattern
);

  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer CELLS = `JX_CELLS;
  localparam integer CW = `JX_CELL_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer LINK_W = CW + 5;
  localparam integer TW = CNT_W;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST = 3'd5;
  localparam [`JX_PHASE_W-1:0] PHASE_IDLE = `JX_PHASE_IDLE;

  // Ghost cell states
  localparam [2:0] ST_INIT = 3'd0;
  localparam [2:0] ST_RING = 3'd1;
  localparam [2:0] ST_OUT = 3'd2;
  localparam [2:0] ST_HELD = 3'd3;
  localparam [2:0] ST_STAGED = 3'd4;
  localparam [2:0] ST_QUEUED = 3'd5;
  localparam [2:0] ST_ALLOC = 3'd6;
  localparam [2:0] ST_COPY = 3'd7;

  // --------------------------------------------------------------------------
  // Start as the reset sweep leaves the unit, and the SC phase walk
  // --------------------------------------------------------------------------
  // The sweep takes 64 cycles, longer than a bounded run can afford, so the
  // run starts in the state that reset and the sweep reach, with every other
  // register free. The start state is listed below the unit.
  wire                   first;
  wire [`JX_PHASE_W-1:0] phase;
  wire                   sc_start;
  wire [`JX_PHASE_W-1:0] phase_next;
  wire                   second_next;

  jx_fv_phase #(
      .START_IN_RESET(0)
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

  wire                      free_valid;
  wire [        CW-1:0]     free_cell;
  wire                      s_ibw_ready;
  wire [              15:0] count;
  wire                      sel_enq_valid;
  wire [        QW-1:0]     sel_enq_queue;
  wire [        NQ-1:0]     queue_aged;
  wire [`JX_NUM_PORTS-1:0]  head_fanout;
  wire                      rd_word_valid;
  wire [`JX_WORD_W-1:0]     rd_word;
  wire                      rd_word_poison;
  wire [`JX_IB_CORR_CHECKS-1:0]   evt_corr_hit;
  wire [`JX_IB_UNCORR_CHECKS-1:0] evt_uncorr_hit;
  wire [`JX_IB_FATAL_CHECKS-1:0]  evt_fatal_hit;

  jx_ibm u_dut (
      .clk           (clk),
      .rst           (rst),
      .sc_phase_next (phase_next),
      .sc_second_next(second_next),
      .sc_count      (sc_count),
      .cfg_age_limit (cfg_age_limit),
      .free_valid    (free_valid),
      .free_cell     (free_cell),
      .free_take     (free_take),
      .s_ibw_valid   (s_ibw_valid),
      .s_ibw_ready   (s_ibw_ready),
      .s_ibw_cell    (s_ibw_cell),
      .s_ibw_word    (s_ibw_word),
      .s_ibw_data    (s_ibw_data),
      .enq_valid     (enq_valid),
      .enq_cell      (enq_cell),
      .enq_class     (enq_class),
      .enq_fcn       (enq_fcn),
      .enq_fanout    (enq_fanout),
      .rel_valid     (rel_valid),
      .rel_cell      (rel_cell),
      .count         (count),
      .sel_enq_valid (sel_enq_valid),
      .sel_enq_queue (sel_enq_queue),
      .queue_aged    (queue_aged),
      .dq_valid      (dq_valid),
      .dq_queue      (dq_queue),
      .head_fanout   (head_fanout),
      .rd_word_valid (rd_word_valid),
      .rd_word       (rd_word),
      .rd_word_poison(rd_word_poison),
      .inj_arm    (inj_arm),
      .inj_pattern    (inj_pattern),
      .evt_corr_hit  (evt_corr_hit),
      .evt_uncorr_hit(evt_uncorr_hit),
      .evt_fatal_hit (evt_fatal_hit)
  );

  // --------------------------------------------------------------------------
  // Ghost owner of every cell
  // --------------------------------------------------------------------------
  // A queued cell carries its queue and a ticket, the queue enqueue count
  // when it was linked. A ring cell carries its free-ring position.
  wire [2:0] own_state[0:CELLS-1];
  wire [CW-1:0] own_pos[0:CELLS-1];
  wire [QW-1:0] own_queue[0:CELLS-1];
  wire [TW-1:0] own_tkt[0:CELLS-1];
  wire [TW-1:0] enq_count[0:NQ-1];
  wire [TW-1:0] deq_count[0:NQ-1];

  // --------------------------------------------------------------------------
  // Interface contract
  // --------------------------------------------------------------------------
  // The ingress takes only an offered cell, and enqueues or releases only a
  // cell that it took and has not yet handed back. The copy selector
  // dequeues only from a queue that held a cell before its SC began, counted
  // from the enqueue reports.
  reg [TW-1:0] port_count_reg[0:NQ-1];
  integer pq;
  always @(*) begin
    for (pq = 0; pq < NQ; pq = pq + 1) if (first) assume (port_count_reg[pq] == {TW{1'b0}});
  end
  always @(posedge clk) begin
    for (pq = 0; pq < NQ; pq = pq + 1) begin
      if (rst) port_count_reg[pq] <= {TW{1'b0}};
      else
        port_count_reg[pq] <= port_count_reg[pq] + (sel_enq_valid && sel_enq_queue == pq) -
            (sc_start && dq_valid && dq_queue == pq);
    end
  end

  wire live = !rst;

  always @(*) begin
    if (live) begin
      if (free_take) assume (free_valid);
      if (enq_valid) assume (own_state[enq_cell] == ST_HELD);
      if (rel_valid) assume (own_state[rel_cell] == ST_HELD);
      if (enq_valid && rel_valid) assume (enq_cell != rel_cell);
      if (sc_start && dq_valid) assume (port_count_reg[dq_queue] != {TW{1'b0}});
    end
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

  // Ring entry at each position, from the bank of its low bit
  wire [LINK_W-1:0] ring_entry[0:CELLS-1];
  genvar gs;
  generate
    for (gs = 0; gs < CELLS; gs = gs + 1) begin : g_ring_entry
      if (gs % 2 == 0) begin : g_even
        assign ring_entry[gs] = u_dut.g_ring_bank[0].u_ring_ram.mem[gs/2];
      end else begin : g_odd
        assign ring_entry[gs] = u_dut.g_ring_bank[1].u_ring_ram.mem[gs/2];
      end
    end
  endgenerate

  // State after reset and sweep: every cell on the ring at its own position
  generate
    for (gs = 0; gs < CELLS; gs = gs + 1) begin : g_swept
      always @(*) if (first) assume (ring_entry[gs] == code_of[gs]);
    end
  endgenerate

  always @(*) begin
    if (first) begin
      assume (!u_dut.init_reg);
      assume (u_dut.ring_rd_ptr_reg == {CW{1'b0}} && u_dut.ring_wr_ptr_reg == {CW{1'b0}});
      assume (u_dut.ring_count_reg == CELLS);
      assume (!u_dut.fetch_valid_reg && !u_dut.free_valid_reg && !u_dut.enq_valid_reg);
      assume (!u_dut.alloc_valid_reg && !u_dut.copy_valid_reg);
      assume (u_dut.u_grid.phase_reg == phase && u_dut.u_grid.start_reg);
      assume (!u_dut.u_grid.second_reg && u_dut.u_grid.slot_start_reg);
      assume (u_dut.qcount_reg == {(NQ * CNT_W) {1'b0}});
    end
  end

  // --------------------------------------------------------------------------
  // Unit events
  // --------------------------------------------------------------------------
  wire          sweep = u_dut.init_reg;
  wire [CW-1:0] sweep_cell = u_dut.init_cell_reg;
  wire [CW-1:0] ring_rd = u_dut.ring_rd_ptr_reg;
  wire [CW-1:0] ring_wr = u_dut.ring_wr_ptr_reg;
  wire [CNT_W-1:0] ring_count = u_dut.ring_count_reg;
  wire          fetched = u_dut.fetch_valid_reg;
  wire          pop = u_dut.pop;
  wire [CW-1:0] pop_cell = u_dut.ring_word[CW-1:0];
  wire          staged = u_dut.enq_valid_reg;
  wire [CW-1:0] staged_cell = u_dut.enq_cell_reg;
  wire [QW-1:0] staged_queue = u_dut.enq_queue_reg;
  wire          alloc_valid = u_dut.alloc_valid_reg;
  wire [CW-1:0] alloc_cell = u_dut.alloc_cell_reg;
  wire [QW-1:0] alloc_queue = u_dut.alloc_queue_reg;
  wire          deq_event = alloc_valid && (phase == 3'd1);
  wire          copy_event = alloc_valid && (phase == PHASE_LAST);
  wire          copy_valid = u_dut.copy_valid_reg;
  wire [CW-1:0] copy_cell = u_dut.copy_cell_reg;
  wire          readout = copy_valid && (phase == 3'd3);
  wire [CW-1:0] readout_pos = rel_valid ? ring_wr + 1'b1 : ring_wr;

  // Enqueue and dequeue counts per queue
  genvar gv;
  generate
    for (gv = 0; gv < NQ; gv = gv + 1) begin : g_count
      reg [TW-1:0] enq_count_reg;
      reg [TW-1:0] deq_count_reg;
      always @(*) if (first) assume (enq_count_reg == {TW{1'b0}} && deq_count_reg == {TW{1'b0}});
      always @(posedge clk) begin
        if (rst) begin
          enq_count_reg <= {TW{1'b0}};
          deq_count_reg <= {TW{1'b0}};
        end else begin
          if (staged && staged_queue == gv) enq_count_reg <= enq_count_reg + 1'b1;
          if (deq_event && alloc_queue == gv) deq_count_reg <= deq_count_reg + 1'b1;
        end
      end
      assign enq_count[gv] = enq_count_reg;
      assign deq_count[gv] = deq_count_reg;
    end
  endgenerate

  // Owner of each cell, moved by the events that name it
  genvar go;
  generate
    for (go = 0; go < CELLS; go = go + 1) begin : g_own
      reg [2:0] state_reg;
      reg [CW-1:0] pos_reg;
      reg [QW-1:0] queue_reg;
      reg [TW-1:0] tkt_reg;
      always @(*) if (first) assume (state_reg == ST_RING && pos_reg == go);
      always @(posedge clk) begin
        if (rst) begin
          state_reg <= ST_INIT;
        end else begin
          if (sweep && sweep_cell == go) begin
            state_reg <= ST_RING;
            pos_reg   <= ring_wr;
          end
          if (sweep && (sweep_cell | 1'b1) == go) begin
            state_reg <= ST_RING;
            pos_reg   <= ring_wr + 1'b1;
          end
          if (free_take && free_cell == go) state_reg <= ST_HELD;
          if (pop && pop_cell == go) state_reg <= ST_OUT;
          if (enq_valid && enq_cell == go) state_reg <= ST_STAGED;
          if (rel_valid && rel_cell == go) begin
            state_reg <= ST_RING;
            pos_reg   <= ring_wr;
          end
          if (staged && staged_cell == go) begin
            state_reg <= ST_QUEUED;
            queue_reg <= staged_queue;
            tkt_reg   <= enq_count[staged_queue];
          end
          if (deq_event && alloc_cell == go) state_reg <= ST_ALLOC;
          if (copy_event && alloc_cell == go) state_reg <= ST_COPY;
          if (readout && copy_cell == go) begin
            state_reg <= ST_RING;
            pos_reg   <= readout_pos;
          end
        end
      end
      assign own_state[go] = state_reg;
      assign own_pos[go]   = pos_reg;
      assign own_queue[go] = queue_reg;
      assign own_tkt[go]   = tkt_reg;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Properties at the events
  // --------------------------------------------------------------------------
  always @(*) begin
    if (live) begin
      // a cell offered to the ingress is free, so it is never held twice.
      // The fetched entry sits one position behind the read pointer.
      if (pop) begin
        assert (own_state[pop_cell] == ST_RING);
        assert (own_pos[pop_cell] == ring_rd - 1'b1);
      end
      // a dequeue unlinks the oldest cell of its queue
      if (deq_event) begin
        assert (own_state[alloc_cell] == ST_QUEUED);
        assert (own_queue[alloc_cell] == alloc_queue);
        assert (own_tkt[alloc_cell] == deq_count[alloc_queue]);
      end
      // the cell read out is the one copied
      if (readout) assert (own_state[copy_cell] == ST_COPY);
      // no list RAM reads the word it writes in the same cycle
      assert (!(u_dut.u_desc_ram.re && u_dut.u_desc_ram.we &&
          u_dut.u_desc_ram.raddr == u_dut.u_desc_ram.waddr));
      assert (!(u_dut.u_link_ram.re && u_dut.u_link_ram.we &&
          u_dut.u_link_ram.raddr == u_dut.u_link_ram.waddr));
      assert (!(u_dut.g_ring_bank[0].u_ring_ram.re && u_dut.g_ring_bank[0].u_ring_ram.we &&
          u_dut.g_ring_bank[0].u_ring_ram.raddr == u_dut.g_ring_bank[0].u_ring_ram.waddr));
      assert (!(u_dut.g_ring_bank[1].u_ring_ram.re && u_dut.g_ring_bank[1].u_ring_ram.we &&
          u_dut.g_ring_bank[1].u_ring_ram.raddr == u_dut.g_ring_bank[1].u_ring_ram.waddr));
    end
  end

  // --------------------------------------------------------------------------
  // Counts: nothing lost or duplicated
  // --------------------------------------------------------------------------
  // The inductive form leaves the sum out, as the middle buffer proof does
`ifndef JX_FV_INDUCTION
  reg [CNT_W-1:0] ring_cells;
  integer gk;
  always @(*) begin
    ring_cells = {CNT_W{1'b0}};
    for (gk = 0; gk < CELLS; gk = gk + 1) ring_cells = ring_cells + (own_state[gk] == ST_RING);
  end

  always @(*) if (live) assert (ring_cells == ring_count + fetched);
`endif

  // --------------------------------------------------------------------------
  // Inductive invariants
  // --------------------------------------------------------------------------
  // These tie the free ring, stages, heads, tails and links to the ghost
  // owners, so that the properties above hold in every reachable state.
`ifdef JX_FV_INDUCTION
  wire [TW-1:0] length[0:NQ-1];

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_queue
      wire [CW-1:0] head = u_dut.head_reg[gq];
      wire [CW-1:0] tail = u_dut.tail_reg[gq];
      assign length[gq] = enq_count[gq] - deq_count[gq];
      always @(*) begin
        if (live) begin
          assert (length[gq] <= CELLS);
          assert (u_dut.qcount_reg[gq*CNT_W+:CNT_W] == length[gq]);
          if (length[gq] != {TW{1'b0}}) begin
            assert (own_state[head] == ST_QUEUED);
            assert (own_queue[head] == gq);
            assert (own_tkt[head] == deq_count[gq]);
            assert (own_state[tail] == ST_QUEUED);
            assert (own_queue[tail] == gq);
            assert (own_tkt[tail] == enq_count[gq] - 1'b1);
          end
          // the port count runs ahead by the dequeue not yet unlinked
          assert (port_count_reg[gq] == length[gq] -
              (phase == 3'd1 && alloc_valid && alloc_queue == gq));
        end
      end
    end
  endgenerate

  // Free ring, sweep and stages
  always @(*) begin
    if (live) begin
      assert (phase != 3'd7);
      assert (ring_count <= CELLS);
      assert (ring_wr == ring_rd + ring_count[CW-1:0]);
      if (sweep) begin
        assert (sweep_cell[0] == 1'b0);
        assert (ring_rd == {CW{1'b0}});
        assert (ring_count == {1'b0, sweep_cell});
        assert (!fetched && !u_dut.free_valid_reg && !staged && !alloc_valid && !copy_valid);
      end
      // the fetched word is the ring entry behind the read pointer
      if (fetched) begin
        assert (ring_count < CELLS);
        assert (u_dut.ring_word == ring_entry[ring_rd-1'b1]);
      end
      if (phase == 3'd1 && alloc_valid) begin
        assert (alloc_cell == u_dut.head_reg[alloc_queue]);
        assert (length[alloc_queue] != {TW{1'b0}});
        // the link read in phase 0, or taken from its write, is the stored one
        if (length[alloc_queue] > 1)
          assert ((u_dut.link_bypass_reg ? u_dut.link_held_reg : u_dut.link_rdata) ==
              u_dut.u_link_ram.mem[alloc_cell]);
      end
    end
  end

  // Every cell against the ring, the stages and the queues
  genvar ga, gb;
  generate
    for (ga = 0; ga < CELLS; ga = ga + 1) begin : g_cell
      localparam [CW-1:0] CELL = ga;
      wire [2:0] st = own_state[ga];
      wire [QW-1:0] queue = own_queue[ga];
      wire [TW-1:0] tkt = own_tkt[ga];
      wire [CW-1:0] pos = own_pos[ga];
      wire [CW-1:0] ring_off = pos - ring_rd;
      wire [LINK_W-1:0] link = u_dut.u_link_ram.mem[ga];
      wire [CW-1:0] next = link[CW-1:0];
      wire is_tail = (tkt == enq_count[queue] - 1'b1);
      wire in_ring = (ring_count == CELLS) || (ring_off < ring_count[CW-1:0]) ||
          (fetched && pos == ring_rd - 1'b1);

      // ring position p holds a ring cell at p
      wire [LINK_W-1:0] ring_word = ring_entry[ga];
      wire [CW-1:0] ring_cell = ring_word[CW-1:0];
      wire [CW-1:0] slot_off = CELL - ring_rd;

      always @(*) begin
        if (live) begin
          assert ((st == ST_INIT) == (sweep && CELL >= sweep_cell));
          assert ((st == ST_OUT) == (u_dut.free_valid_reg && u_dut.free_cell_reg == CELL));
          assert ((st == ST_STAGED) == (staged && staged_cell == CELL));
          assert ((st == ST_ALLOC) ==
              (alloc_valid && alloc_cell == CELL && phase >= 3'd2 && phase <= PHASE_LAST));
          assert ((st == ST_COPY) == (copy_valid && copy_cell == CELL &&
              (phase <= 3'd3 || phase == PHASE_IDLE)));
          if (st == ST_RING) begin
            assert (in_ring);
            assert (ring_entry[pos] == code_of[ga]);
          end
          if (ring_count == CELLS || slot_off < ring_count[CW-1:0]) begin
            assert (own_state[ring_cell] == ST_RING);
            assert (own_pos[ring_cell] == CELL);
          end
          if (st == ST_QUEUED) begin
            assert (tkt - deq_count[queue] < length[queue]);
            if (tkt == deq_count[queue]) assert (u_dut.head_reg[queue] == CELL);
            if (!is_tail) begin
              assert (link == code_of[next]);
              assert (own_state[next] == ST_QUEUED);
              assert (own_queue[next] == queue);
              assert (own_tkt[next] == tkt + 1'b1);
            end
          end
        end
      end

      // no two queued cells share a place
      for (gb = ga + 1; gb < CELLS; gb = gb + 1) begin : g_pair
        always @(*) begin
          if (live && st == ST_QUEUED && own_state[gb] == ST_QUEUED && queue == own_queue[gb])
            assert (tkt != own_tkt[gb]);
        end
      end
    end
  endgenerate

`endif

endmodule
