// ============================================================================
// jx_matcher_sva.sv : match, count and credit checks
// ============================================================================

`include "jx_defs.vh"

module jx_matcher_sva (
    input wire                                     clk,
    input wire                                     rst,
    input wire                                     sc_start,
    input wire [                  `JX_PHASE_W-1:0] sc_phase,
    input wire [                `JX_NUM_PORTS-1:0] cp_valid,
    input wire [     `JX_NUM_PORTS*`JX_PORT_W-1:0] cp_output,
    input wire [                `JX_NUM_PORTS-1:0] cp_class,
    input wire [                `JX_NUM_PORTS-1:0] cr_valid,
    input wire [                `JX_NUM_PORTS-1:0] cr_class,
    input wire [                `JX_NUM_PORTS-1:0] gnt_valid,
    input wire [     `JX_NUM_PORTS*`JX_PORT_W-1:0] gnt_output,
    input wire [                `JX_NUM_PORTS-1:0] gnt_class,
    input wire [                `JX_NUM_PORTS-1:0] out_valid,
    input wire [     `JX_NUM_PORTS*`JX_PORT_W-1:0] out_src,
    input wire [                `JX_NUM_PORTS-1:0] out_class,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] reserve_ok,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] head_aged,
    // Internal state
    input wire [               `JX_CELL_CNT_W-1:0] count_reg       [`JX_NUM_PORTS*`JX_NUM_QUEUES],
    input wire [                              6:0] shared_used_reg [             2*`JX_NUM_PORTS],
    input wire [              2*`JX_NUM_PORTS-1:0] reserve_used_reg,
    input wire [2*`JX_NUM_PORTS*`JX_NUM_PORTS-1:0] req_reg,
    input wire [                `JX_NUM_PORTS-1:0] mb_free_reg     [                           4],
    input wire [                `JX_NUM_PORTS-1:0] out_free_reg    [                           4],
    input wire [     `JX_NUM_PORTS*`JX_PORT_W-1:0] mb_diag_reg     [                           4],
    input wire [                `JX_NUM_PORTS-1:0] mb_class_reg    [                           4],
    input wire [  `JX_NUM_PORTS*`JX_NUM_PORTS-1:0] promote_reg,
    input wire [                   `JX_PORT_W-1:0] start_used_reg,
    input wire [                `JX_NUM_PORTS-1:0] res_out_shared_reg,
    input wire [                   `JX_PORT_W-1:0] rsv_ptr_reg     [          `JX_NUM_QUEUES],
    input wire [                `JX_NUM_PORTS-1:0] rsv_pick_reg    [          `JX_NUM_QUEUES]
);

  localparam int NP = `JX_NUM_PORTS;
  localparam int PW = `JX_PORT_W;
  localparam int NQ = `JX_NUM_QUEUES;
  localparam int QW = `JX_QUEUE_W;
  localparam int CNT_W = `JX_CELL_CNT_W;
  localparam int POOL = 126;
  // Stage registers after pass one and after pass two
  localparam int PASS1_DONE = 1;
  localparam int PASS2_DONE = 3;

  // ==========================================================================
  // Outputs held, one grant per buffer and per output
  // ==========================================================================
  // The match changes only on the edge that ends phase 5
  a_held :
  assert property (@(posedge clk) disable iff (rst) (sc_phase != 3'd5) |=> $stable(
      {gnt_valid, gnt_output, gnt_class, out_valid, out_src, out_class}
  ));

  a_same_count :
  assert property (@(posedge clk) disable iff (rst) $countones(gnt_valid) == $countones(out_valid));

  generate
    for (genvar gm = 0; gm < NP; gm++) begin : g_mb
      wire [PW-1:0] gout = gnt_output[gm*PW+:PW];

      a_out_agrees :
      assert property (@(posedge clk) disable iff (rst)
          gnt_valid[gm] |-> out_valid[gout] && out_src[gout*PW+:PW] == gm &&
              out_class[gout] == gnt_class[gm]);
    end
  endgenerate

  // ==========================================================================
  // VOQ counts against the copies and grants seen at the ports
  // ==========================================================================
  // Copies held in SC g-1 and grants of M(g-1) both count from SC g on.
  logic [CNT_W-1:0] shadow      [NP*NQ];
  logic [   NP-1:0] cp_seen;
  logic [NP*QW-1:0] cp_voq_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k < NP * NQ; k++) shadow[k] <= '0;
      cp_seen     <= '0;
      cp_voq_seen <= '0;
    end else if (sc_start) begin
      for (int m = 0; m < NP; m++) begin
        for (int v = 0; v < NQ; v++) begin
          shadow[m*NQ+v] <= shadow[m*NQ+v] +
              CNT_W'(cp_seen[m] && cp_voq_seen[m*QW+:QW] == QW'(v)) -
              CNT_W'(gnt_valid[m] && {gnt_class[m], gnt_output[m*PW+:PW]} == QW'(v));
        end
        cp_voq_seen[m*QW+:QW] <= {cp_class[m], cp_output[m*PW+:PW]};
      end
      cp_seen <= cp_valid;
    end
  end

  generate
    for (genvar gm = 0; gm < NP; gm++) begin : g_grant
      wire [QW-1:0] gvoq = {gnt_class[gm], gnt_output[gm*PW+:PW]};

      // Never a grant for a cell that an earlier match already granted
      a_grant_ungranted :
      assert property (@(posedge clk) disable iff (rst)
          sc_start && gnt_valid[gm] |-> shadow[gm*NQ+int'(gvoq)] != '0);
    end

    for (genvar gk = 0; gk < NP * NQ; gk++) begin : g_count
      a_count_net :
      assert property (@(posedge clk) disable iff (rst) count_reg[gk] == shadow[gk]);
    end
  endgenerate

  // ==========================================================================
  // Maximal passes
  // ==========================================================================
  // Pass one takes the high-class requests and the promoted low-class ones,
  // pass two the low-class requests on what pass one left free.
  generate
    for (genvar gm = 0; gm < NP; gm++) begin : g_max_mb
      for (genvar gu = 0; gu < NP; gu++) begin : g_max_out
        a_pass1_maximal :
        assert property (@(posedge clk) disable iff (rst)
            sc_phase == 3'd3 && req_reg[gm*NP+gu] |->
                !mb_free_reg[PASS1_DONE][gm] || !out_free_reg[PASS1_DONE][gu]);

        a_pass2_maximal :
        assert property (@(posedge clk) disable iff (rst)
            sc_phase == 3'd5 && req_reg[(NP+gm)*NP+gu] |->
                !mb_free_reg[PASS2_DONE][gm] || !out_free_reg[PASS2_DONE][gu]);
      end

      // A pass-one grant is a pass-one request, and its class is low exactly
      // where the pair was promoted
      wire [PW-1:0] pass1_u = PW'(gm) + mb_diag_reg[PASS1_DONE][gm*PW+:PW];

      a_pass1_requested :
      assert property (@(posedge clk) disable iff (rst)
          sc_phase == 3'd3 && !mb_free_reg[PASS1_DONE][gm] |-> req_reg[gm*NP+int'(pass1_u)]);

      a_pass1_class :
      assert property (@(posedge clk) disable iff (rst)
          sc_phase == 3'd3 && !mb_free_reg[PASS1_DONE][gm] |->
              mb_class_reg[PASS1_DONE][gm] == promote_reg[gm*NP+int'(pass1_u)]);
    end
  endgenerate

  // ==========================================================================
  // Promotion
  // ==========================================================================
  // Aged flags as M(g) sees them, without the VOQ that M(g-1) granted
  logic [NP*NQ-1:0] aged_seen;
  logic [NP*NQ-1:0] eligible_seen;
  logic [NP*NQ-1:0] granted_now;

  always_comb begin
    for (int m = 0; m < NP; m++) begin
      for (int v = 0; v < NQ; v++) begin
        granted_now[m*NQ+v] = gnt_valid[m] && {gnt_class[m], gnt_output[m*PW+:PW]} == QW'(v);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      aged_seen     <= '0;
      eligible_seen <= '0;
    end else if (sc_start) begin
      aged_seen     <= head_aged & ~granted_now;
      eligible_seen <= reserve_ok & ~granted_now;
    end
  end

  // A promoted pair has an aged low-class request, and its high-class head,
  // if it requests, is not aged
  generate
    for (genvar gm = 0; gm < NP; gm++) begin : g_promote_mb
      for (genvar gu = 0; gu < NP; gu++) begin : g_promote_out
        wire [PW-1:0] out_code = PW'(gu) + start_used_reg;
        wire [QW-1:0] low_voq = {1'b1, out_code};
        wire [QW-1:0] high_voq = {1'b0, out_code};

        a_promote_aged :
        assert property (@(posedge clk) disable iff (rst)
            promote_reg[gm*NP+gu] |->
                req_reg[(NP+gm)*NP+gu] && req_reg[gm*NP+gu] &&
                aged_seen[gm*NQ+int'(low_voq)]);

        a_promote_high_fresh :
        assert property (@(posedge clk) disable iff (rst)
            promote_reg[gm*NP+gu] |-> !aged_seen[gm*NQ+int'(high_voq)]);
      end
    end
  endgenerate

  // ==========================================================================
  // Reserve pick
  // ==========================================================================
  // Pick that the match of this SC uses, taken at its sc_start
  logic [NP-1:0] pick_used[NQ];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int q = 0; q < NQ; q++) pick_used[q] <= '0;
    end else if (sc_start) begin
      for (int q = 0; q < NQ; q++) pick_used[q] <= rsv_pick_reg[q];
    end
  end

  generate
    for (genvar gq = 0; gq < NQ; gq++) begin : g_pick
      localparam int O = gq % NP;
      localparam int C = gq / NP;
      wire reserve_landed = out_valid[O] && out_class[O] == C[0] && !res_out_shared_reg[O];
      wire [NP-1:0] eligible;
      logic [NP-1:0] pick_expect;
      logic [PW-1:0] ptr_expect;

      // The eligible buffer nearest to the pointer in rotating order
      always_comb begin
        logic [PW-1:0] dist_m;
        logic [PW-1:0] dist_k;
        for (int m = 0; m < NP; m++) begin
          dist_m = PW'(m) - rsv_ptr_reg[gq];
          pick_expect[m] = eligible[m];
          for (int k = 0; k < NP; k++) begin
            dist_k = PW'(k) - rsv_ptr_reg[gq];
            if (eligible[k] && dist_k < dist_m) pick_expect[m] = 1'b0;
          end
        end
      end

      for (genvar gm = 0; gm < NP; gm++) begin : g_eligible
        assign eligible[gm] = eligible_seen[gm*NQ+gq];
      end

      // The pointer moves past the buffer granted the reserved slot, where
      // the grant lands, and holds otherwise
      always_ff @(posedge clk) begin
        if (rst) ptr_expect <= '0;
        else if (sc_start && reserve_landed) ptr_expect <= out_src[O*PW+:PW] + PW'(1);
      end

      a_ptr_rule :
      assert property (@(posedge clk) disable iff (rst) rsv_ptr_reg[gq] == ptr_expect);

      // Pick, pointer and eligible sample all load at sc_start
      a_pick_first :
      assert property (@(posedge clk) disable iff (rst) rsv_pick_reg[gq] == pick_expect);

      a_pick_onehot :
      assert property (@(posedge clk) disable iff (rst) $onehot0(rsv_pick_reg[gq]));

      // A reserved slot goes only to the pick of its match
      a_reserve_to_pick :
      assert property (@(posedge clk) disable iff (rst)
          sc_start && reserve_landed |-> pick_used[gq][out_src[O*PW+:PW]]);
    end
  endgenerate

  // ==========================================================================
  // Credits
  // ==========================================================================
  // Outstanding slots per output: grants taken minus slots returned
  logic [7:0] outstanding[NP];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int o = 0; o < NP; o++) outstanding[o] <= '0;
    end else begin
      for (int o = 0; o < NP; o++) begin
        outstanding[o] <= outstanding[o] + 8'(sc_start && out_valid[o]) - 8'(cr_valid[o]);
      end
    end
  end

  generate
    for (genvar go = 0; go < NP; go++) begin : g_credit
      wire [7:0] used = 8'(shared_used_reg[go]) + 8'(shared_used_reg[NP+go]) +
          8'(reserve_used_reg[go]) + 8'(reserve_used_reg[NP+go]);

      a_pool :
      assert property (@(posedge clk) disable iff (rst)
          int'(shared_used_reg[go]) + int'(shared_used_reg[NP+go]) <= POOL);

      // Every slot comes back, so an idle output has its whole pool
      a_conserved :
      assert property (@(posedge clk) disable iff (rst) used == outstanding[go]);

      a_full_when_idle :
      assert property (@(posedge clk) disable iff (rst) outstanding[go] == '0 |-> used == '0);

      // A return refills a slot of its own class
      a_return_class :
      assert property (@(posedge clk) disable iff (rst)
          cr_valid[go] && !(sc_start && out_valid[go] && out_class[go] == cr_class[go]) |->
              shared_used_reg[int'(cr_class[go])*NP+go] != '0 ||
              reserve_used_reg[int'(cr_class[go])*NP+go]);

      a_return_owed :
      assert property (@(posedge clk) disable iff (rst)
          cr_valid[go] |-> outstanding[go] != '0 || (sc_start && out_valid[go]));
    end
  endgenerate

endmodule

bind jx_matcher jx_matcher_sva u_sva (
    .clk             (clk),
    .rst             (rst),
    .sc_start        (sc_start),
    .sc_phase        (sc_phase),
    .cp_valid        (cp_valid),
    .cp_output       (cp_output),
    .cp_class        (cp_class),
    .cr_valid        (cr_valid),
    .cr_class        (cr_class),
    .gnt_valid       (gnt_valid),
    .gnt_output      (gnt_output),
    .gnt_class       (gnt_class),
    .out_valid       (out_valid),
    .out_src         (out_src),
    .out_class       (out_class),
    .reserve_ok      (reserve_ok),
    .head_aged       (head_aged),
    .count_reg       (count_reg),
    .shared_used_reg (shared_used_reg),
    .reserve_used_reg(reserve_used_reg),
    .req_reg         (req_reg),
    .mb_free_reg     (mb_free_reg),
    .out_free_reg    (out_free_reg),
    .mb_diag_reg     (mb_diag_reg),
    .mb_class_reg    (mb_class_reg),
    .promote_reg     (promote_reg),
    .start_used_reg  (start_used_reg),
    .res_out_shared_reg(res_out_shared_reg),
    .rsv_ptr_reg     (rsv_ptr_reg),
    .rsv_pick_reg    (rsv_pick_reg)
);
