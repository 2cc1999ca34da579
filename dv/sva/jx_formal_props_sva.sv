// ============================================================================
// jx_formal_props_sva.sv : simulation form of the formal properties
// ============================================================================

`include "jx_defs.vh"

// One file holds the checkers of every formally proved unit
/* verilator lint_off DECLFILENAME */

// ============================================================================
// FIFO: count, order, nothing lost or duplicated
// ============================================================================
module jx_fifo_props_sva #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input wire               clk,
    input wire               rst,
    input wire               s_valid,
    input wire               s_ready,
    input wire [  WIDTH-1:0] s_data,
    input wire               m_valid,
    input wire               m_ready,
    input wire [  WIDTH-1:0] m_data,
    input wire [COUNT_W-1:0] count
);

  logic [WIDTH-1:0] stored                    [$];
  logic [WIDTH-1:0] head;
  int               stored_count;

  wire              push = s_valid && s_ready;
  wire              pop = m_valid && m_ready;

  assign head         = (stored.size() != 0) ? stored[0] : '0;
  assign stored_count = stored.size();

  always_ff @(posedge clk) begin
    if (rst) begin
      stored.delete();
    end else begin
      if (pop && stored.size() != 0) void'(stored.pop_front());
      if (push) stored.push_back(s_data);
    end
  end

  a_count :
  assert property (@(posedge clk) disable iff (rst) int'(count) == stored_count);

  a_flags :
  assert property (@(posedge clk) disable iff (rst)
      s_ready == (stored_count != DEPTH) && m_valid == (stored_count != 0));

  a_order :
  assert property (@(posedge clk) disable iff (rst) pop |-> m_data == head);

endmodule

bind jx_fifo jx_fifo_props_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_props (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

// ============================================================================
// Slot timer: SC length and progress
// ============================================================================
module jx_slot_timer_props_sva (
    input wire                   clk,
    input wire                   rst,
    input wire                   sc_start,
    input wire [`JX_PHASE_W-1:0] sc_phase
);

  localparam logic [`JX_PHASE_W-1:0] PHASE_IDLE = `JX_PHASE_IDLE;

  // Never shorter than six cycles
  a_sc_min :
  assert property (@(posedge clk) disable iff (rst)
      sc_start |=> !sc_start ##1 !sc_start ##1 !sc_start ##1 !sc_start ##1 !sc_start);

  // Six cycles unless stretched
  a_sc_six :
  assert property (@(posedge clk) disable iff (rst)
      sc_start |-> ##6 (sc_start || sc_phase == PHASE_IDLE));

  // Next start within 17 cycles
  a_sc_progress :
  assert property (@(posedge clk) disable iff (rst) sc_start |=> ##[0:16] sc_start);

endmodule

bind jx_slot_timer jx_slot_timer_props_sva u_props (
    .clk     (clk),
    .rst     (rst),
    .sc_start(sc_start),
    .sc_phase(sc_phase)
);

// ============================================================================
// Matcher: one-to-one, requested pairs only, maximal passes, credits
// ============================================================================
module jx_matcher_props_sva (
    input wire                                    clk,
    input wire                                    rst,
    input wire                                    sc_start,
    input wire [                 `JX_PHASE_W-1:0] sc_phase,
    input wire [                            13:0] cfg_class_limit,
    input wire [               `JX_NUM_PORTS-1:0] cp_valid,
    input wire [    `JX_NUM_PORTS*`JX_PORT_W-1:0] cp_output,
    input wire [               `JX_NUM_PORTS-1:0] cp_class,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] reserve_ok,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] head_aged,
    input wire [               `JX_NUM_PORTS-1:0] cr_valid,
    input wire [               `JX_NUM_PORTS-1:0] cr_class,
    input wire [               `JX_NUM_PORTS-1:0] gnt_valid,
    input wire [    `JX_NUM_PORTS*`JX_PORT_W-1:0] gnt_output,
    input wire [               `JX_NUM_PORTS-1:0] gnt_class,
    input wire [               `JX_NUM_PORTS-1:0] out_valid,
    input wire [    `JX_NUM_PORTS*`JX_PORT_W-1:0] out_src,
    input wire [               `JX_NUM_PORTS-1:0] out_class
);

  localparam int NP = `JX_NUM_PORTS;
  localparam int PW = `JX_PORT_W;
  localparam int NQ = `JX_NUM_QUEUES;
  localparam int QW = `JX_QUEUE_W;
  localparam int CNT_W = `JX_CELL_CNT_W;
  localparam int LIMIT_W = 7;
  localparam int NR = 2 * NP * NP;
  localparam int NM = NP * NP;
  localparam int POOL = 126;

  // --------------------------------------------------------------------------
  // Reference counts and credits from the ports
  // --------------------------------------------------------------------------
  logic [  CNT_W-1:0] cnt             [NP*NQ];
  logic [     NP-1:0] cp_seen;
  logic [  NP*QW-1:0] cp_voq;
  logic [LIMIT_W-1:0] shared          [ 2*NP];
  logic [   2*NP-1:0] reserve;
  logic [     NR-1:0] req_seen;
  logic [   2*NP-1:0] take_shared;
  logic               match_seen;
  logic               limit_fixed;
  logic [       13:0] limit_first;
  logic [     PW-1:0] rsv_ptr         [   NQ];
  logic [     NP-1:0] rsv_pick        [   NQ];
  logic [     NP-1:0] pick_seen       [   NQ];
  logic [     NM-1:0] pass1_seen;
  logic [     NM-1:0] promote_seen;

  logic [  CNT_W-1:0] cnt_view        [NP*NQ];
  logic [LIMIT_W-1:0] shared_view     [ 2*NP];
  logic [   2*NP-1:0] reserve_view;
  logic [   2*NP-1:0] shared_ok_view;
  logic [     NR-1:0] req_view;
  logic [   2*NP-1:0] lands;
  logic [   2*NP-1:0] give_back;
  logic [   2*NP-1:0] land_on_reserve;
  logic [   2*NP-1:0] return_unheld;
  logic [        7:0] shared_out      [   NP];
  logic [        7:0] total_out       [   NP];
  logic [  NP*NQ-1:0] granted_view;
  logic [  NP*NQ-1:0] aged_view;
  logic [     NM-1:0] promote_view;
  logic [     NM-1:0] pass1_view;
  logic [     PW-1:0] ptr_view        [   NQ];
  logic [     NP-1:0] pick_view       [   NQ];
  logic [     NP-1:0] eligible;

  // First eligible buffer from the pointer on, in rotating order
  function automatic logic [NP-1:0] first_from(input logic [NP-1:0] elig, input logic [PW-1:0] ptr);
    for (int k = 0; k < NP; k++) begin
      int mb = (int'(ptr) + k) % NP;
      if (elig[mb]) return NP'(1) << mb;
    end
    return '0;
  endfunction

  always_comb begin
    for (int k = 0; k < 2 * NP; k++) begin
      lands[k] = sc_start && out_valid[k%NP] && (out_class[k%NP] == (k >= NP));
      give_back[k] = cr_valid[k%NP] && (cr_class[k%NP] == (k >= NP));
      shared_view[k] = shared[k] + LIMIT_W'(lands[k] && take_shared[k]);
      reserve_view[k] = reserve[k] || (lands[k] && !take_shared[k]);
      land_on_reserve[k] = lands[k] && !take_shared[k] && reserve[k];
      return_unheld[k] = give_back[k] && !reserve_view[k] && shared_view[k] == '0;
    end
    for (int m = 0; m < NP; m++) begin
      for (int q = 0; q < NQ; q++) begin
        granted_view[m*NQ+q] = gnt_valid[m] && {gnt_class[m], gnt_output[m*PW+:PW]} == QW'(q);
        aged_view[m*NQ+q] = head_aged[m*NQ+q] && !granted_view[m*NQ+q];
        cnt_view[m*NQ+q] = cnt[m*NQ+q] + CNT_W'(cp_seen[m] && cp_voq[m*QW+:QW] == QW'(q)) -
            CNT_W'(granted_view[m*NQ+q]);
      end
    end
    // The pointer moves past the buffer granted the reserved slot, and the
    // pick taken now serves the next match
    for (int q = 0; q < NQ; q++) begin
      ptr_view[q] = (lands[q] && !take_shared[q]) ? out_src[(q%NP)*PW+:PW] + PW'(1) : rsv_ptr[q];
      for (int m = 0; m < NP; m++) eligible[m] = reserve_ok[m*NQ+q] && !granted_view[m*NQ+q];
      pick_view[q] = first_from(eligible, ptr_view[q]);
    end
    for (int o = 0; o < NP; o++) begin
      shared_out[o] = 8'(shared_view[o]) + 8'(shared_view[NP+o]);
      total_out[o]  = shared_out[o] + 8'(reserve_view[o]) + 8'(reserve_view[NP+o]);
      for (int c = 0; c < 2; c++) begin
        shared_ok_view[c*NP+o] = (shared_out[o] < 8'(POOL)) &&
            (shared_view[c*NP+o] < cfg_class_limit[c*LIMIT_W+:LIMIT_W]);
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int m = 0; m < NP; m++) begin
        for (int o = 0; o < NP; o++) begin
          req_view[(c*NP+m)*NP+o] = (cnt_view[m*NQ+c*NP+o] != '0) &&
              (shared_ok_view[c*NP+o] || (!reserve_view[c*NP+o] && reserve_ok[m*NQ+c*NP+o] &&
              !granted_view[m*NQ+c*NP+o] && rsv_pick[c*NP+o][m]));
        end
      end
    end
    // Pass one takes the high class and the aged low-class heads whose
    // high-class head is not aged as well
    for (int m = 0; m < NP; m++) begin
      for (int o = 0; o < NP; o++) begin
        promote_view[m*NP+o] = req_view[(NP+m)*NP+o] && aged_view[m*NQ+NP+o] &&
            !(req_view[m*NP+o] && aged_view[m*NQ+o]);
        pass1_view[m*NP+o] = req_view[m*NP+o] || promote_view[m*NP+o];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k < NP * NQ; k++) cnt[k] <= '0;
      for (int k = 0; k < 2 * NP; k++) shared[k] <= '0;
      reserve     <= '0;
      cp_seen     <= '0;
      cp_voq      <= '0;
      req_seen    <= '0;
      take_shared <= '0;
      match_seen  <= 1'b0;
      limit_fixed <= 1'b1;
      limit_first <= cfg_class_limit;
      pass1_seen   <= '0;
      promote_seen <= '0;
      for (int q = 0; q < NQ; q++) begin
        rsv_ptr[q]   <= '0;
        rsv_pick[q]  <= '0;
        pick_seen[q] <= '0;
      end
    end else begin
      for (int k = 0; k < 2 * NP; k++) begin
        shared[k] <= shared_view[k] - LIMIT_W'(give_back[k] && !reserve_view[k] && shared_view[k] != '0);
      end
      reserve <= reserve_view & ~give_back;
      if (cfg_class_limit != limit_first) limit_fixed <= 1'b0;
      if (sc_start) begin
        for (int k = 0; k < NP * NQ; k++) cnt[k] <= cnt_view[k];
        cp_seen <= cp_valid;
        for (int m = 0; m < NP; m++) cp_voq[m*QW+:QW] <= {cp_class[m], cp_output[m*PW+:PW]};
        req_seen    <= req_view;
        take_shared <= shared_ok_view;
        match_seen  <= 1'b1;
        pass1_seen   <= pass1_view;
        promote_seen <= promote_view;
        for (int q = 0; q < NQ; q++) begin
          rsv_ptr[q]   <= ptr_view[q];
          rsv_pick[q]  <= pick_view[q];
          pick_seen[q] <= rsv_pick[q];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credits never exceed the pool
  // --------------------------------------------------------------------------
  a_return_held :
  assert property (@(posedge clk) disable iff (rst) return_unheld == '0);

  a_reserve_single :
  assert property (@(posedge clk) disable iff (rst) land_on_reserve == '0);

  generate
    for (genvar go = 0; go < NP; go++) begin : g_pool
      a_shared_pool :
      assert property (@(posedge clk) disable iff (rst) shared_out[go] <= 8'(POOL));

      a_total_pool :
      assert property (@(posedge clk) disable iff (rst) total_out[go] <= 8'(POOL + 2));

      // A lowered limit can leave a class above it until it drains, so the
      // bound is checked only while the limit is the one taken at reset
      for (genvar gc = 0; gc < 2; gc++) begin : g_class
        a_class_limit :
        assert property (@(posedge clk) disable iff (rst)
            limit_fixed && cfg_class_limit == limit_first &&
                cfg_class_limit[gc*LIMIT_W+:LIMIT_W] <= LIMIT_W'(POOL) |->
                shared_view[gc*NP+go] <= cfg_class_limit[gc*LIMIT_W+:LIMIT_W]);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Match where it lands
  // --------------------------------------------------------------------------
  generate
    for (genvar gm = 0; gm < NP; gm++) begin : g_mb
      wire [PW-1:0] gout = gnt_output[gm*PW+:PW];

      for (genvar gn = gm + 1; gn < NP; gn++) begin : g_other
        a_one_to_one :
        assert property (@(posedge clk) disable iff (rst)
            sc_start && gnt_valid[gm] && gnt_valid[gn] |-> gout != gnt_output[gn*PW+:PW]);
      end

      // Requested pairs only, so no VOQ count underflows
      a_requested :
      assert property (@(posedge clk) disable iff (rst)
          sc_start && match_seen && gnt_valid[gm] |->
              req_seen[(int'(gnt_class[gm])*NP+gm)*NP+int'(gout)]);

      a_class_idle :
      assert property (@(posedge clk) disable iff (rst) !gnt_valid[gm] |-> !gnt_class[gm]);

      a_out_inverse :
      assert property (@(posedge clk) disable iff (rst)
          sc_start && gnt_valid[gm] |->
              out_valid[gout] && out_src[gout*PW+:PW] == PW'(gm) && out_class[gout] == gnt_class[gm]);

      // A grant on a pair with a pass-one request was made in pass one, since
      // pass one is maximal, and takes the low class exactly where promoted
      a_pass1_class :
      assert property (@(posedge clk) disable iff (rst)
          sc_start && match_seen && gnt_valid[gm] && pass1_seen[gm*NP+int'(gout)] |->
              gnt_class[gm] == promote_seen[gm*NP+int'(gout)]);

      // A reserved slot goes only to the pick of its match
      a_reserve_to_pick :
      assert property (@(posedge clk) disable iff (rst)
          sc_start && match_seen && gnt_valid[gm] && !take_shared[int'(gnt_class[gm])*NP+int'(gout)] |->
              pick_seen[int'(gnt_class[gm])*NP+int'(gout)][gm]);

      for (genvar go = 0; go < NP; go++) begin : g_pair
        a_pass1_maximal :
        assert property (@(posedge clk) disable iff (rst)
            sc_start && match_seen && pass1_seen[gm*NP+go] |->
                (gnt_valid[gm] && pass1_seen[gm*NP+int'(gout)]) ||
                (out_valid[go] && pass1_seen[int'(out_src[go*PW+:PW])*NP+go]));

        a_pass2_maximal :
        assert property (@(posedge clk) disable iff (rst)
            sc_start && match_seen && req_seen[(NP+gm)*NP+go] |-> gnt_valid[gm] || out_valid[go]);
      end
    end
  endgenerate

  a_out_count :
  assert property (@(posedge clk) disable iff (rst) sc_start |-> $countones(
      out_valid
  ) == $countones(
      gnt_valid
  ));

  // The match changes only on the edge that ends phase 5
  a_held :
  assert property (@(posedge clk) disable iff (rst) (sc_phase != 3'd5) |=> $stable(
      {gnt_valid, gnt_output, gnt_class, out_valid, out_src, out_class}
  ));

endmodule

bind jx_matcher jx_matcher_props_sva u_props (
    .clk            (clk),
    .rst            (rst),
    .sc_start       (sc_start),
    .sc_phase       (sc_phase),
    .cfg_class_limit(cfg_class_limit),
    .cp_valid       (cp_valid),
    .cp_output      (cp_output),
    .cp_class       (cp_class),
    .reserve_ok     (reserve_ok),
    .head_aged      (head_aged),
    .cr_valid       (cr_valid),
    .cr_class       (cr_class),
    .gnt_valid      (gnt_valid),
    .gnt_output     (gnt_output),
    .gnt_class      (gnt_class),
    .out_valid      (out_valid),
    .out_src        (out_src),
    .out_class      (out_class)
);
