// ============================================================================
// jx_matcher_fv.sv : formal wrapper of the stage-two matcher
// ============================================================================

`include "jx_defs.vh"

module jx_matcher_fv (
    input wire                                    clk,
    input wire                                    rst,
    input wire                                    stretch,
    input wire [               `JX_NUM_PORTS-1:0] cp_valid,
    input wire [    `JX_NUM_PORTS*`JX_PORT_W-1:0] cp_output,
    input wire [               `JX_NUM_PORTS-1:0] cp_class,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] reserve_ok,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] head_aged,
    input wire [               `JX_NUM_PORTS-1:0] cr_valid,
    input wire [               `JX_NUM_PORTS-1:0] cr_class
);

  localparam integer NP = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer LIMIT_W = 7;
  localparam integer NR = 2 * NP * NP;
  localparam integer NM = NP * NP;
  localparam [LIMIT_W-1:0] SHARED_SLOTS = 7'd126;

  (* anyconst *) wire [2*LIMIT_W-1:0] cfg_class_limit;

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

  // Stretched SCs only where the proof asks for them
`ifdef JX_FV_NO_STRETCH
  always @(*) assume (!stretch);
`endif

  wire [   NP-1:0] gnt_valid;
  wire [NP*PW-1:0] gnt_output;
  wire [   NP-1:0] gnt_class;
  wire [   NP-1:0] out_valid;
  wire [NP*PW-1:0] out_src;
  wire [   NP-1:0] out_class;

  jx_matcher u_dut (
      .clk            (clk),
      .rst            (rst),
      .sc_phase_next  (phase_next),
      .sc_second_next (second_next),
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

  // --------------------------------------------------------------------------
  // Reference VOQ counts and credits
  // --------------------------------------------------------------------------
  reg [  CNT_W-1:0] cnt_reg         [0:NP*NQ-1];
  reg [     NP-1:0] cp_seen_reg;
  reg [  NP*QW-1:0] cp_voq_reg;
  reg [LIMIT_W-1:0] shared_reg      [ 0:2*NP-1];
  reg [   2*NP-1:0] reserve_reg;
  reg [     NR-1:0] req_ref_reg;
  reg [   2*NP-1:0] take_shared_reg;
  reg               req_seen_reg;
  reg [  NQ*PW-1:0] ptr_reg;
  reg [  NQ*NP-1:0] pick_reg;
  reg [  NQ*NP-1:0] pick_used_reg;
  reg [     NM-1:0] pass1_ref_reg;
  reg [     NM-1:0] promote_ref_reg;

  reg [  CNT_W-1:0] cnt_view        [0:NP*NQ-1];
  reg [LIMIT_W-1:0] shared_view     [ 0:2*NP-1];
  reg [   2*NP-1:0] reserve_view;
  reg [   2*NP-1:0] shared_ok_view;
  reg [     NR-1:0] req_ref;
  reg [   2*NP-1:0] lands;
  reg [   2*NP-1:0] give_back;
  reg [LIMIT_W-1:0] shared_after    [ 0:2*NP-1];
  reg [   2*NP-1:0] reserve_after;
  reg [   2*NP-1:0] land_error;
  reg [     NP-1:0] return_error;
  reg [        7:0] total_out       [   0:NP-1];
  reg [  NP*NQ-1:0] granted_ref;
  reg [  NP*NQ-1:0] aged_ref;
  reg [  NQ*PW-1:0] ptr_view;
  reg [  NQ*NP-1:0] pick_view;
  reg [     NM-1:0] promote_ref;
  reg [     NM-1:0] pass1_ref;

  always @(*) begin : ref_view
    integer m, q, o, c, k;
    reg [PW-1:0] dist_m;
    reg [PW-1:0] dist_k;
    // grants of the previous match land at sc_start
    for (k = 0; k < 2 * NP; k = k + 1) begin
      c = k / NP;
      o = k % NP;
      lands[k] = sc_start && out_valid[o] && (out_class[o] == c[0]);
    end
    for (m = 0; m < NP; m = m + 1) begin
      for (q = 0; q < NQ; q = q + 1) begin
        granted_ref[m*NQ+q] = gnt_valid[m] && {gnt_class[m], gnt_output[m*PW+:PW]} == q[QW-1:0];
        aged_ref[m*NQ+q] = head_aged[m*NQ+q] && !granted_ref[m*NQ+q];
        cnt_view[m*NQ+q] = cnt_reg[m*NQ+q]
            + ((cp_seen_reg[m] && cp_voq_reg[m*QW+:QW] == q[QW-1:0]) ? 1'b1 : 1'b0)
            - (granted_ref[m*NQ+q] ? 1'b1 : 1'b0);
      end
    end
    land_error = {2 * NP{1'b0}};
    for (k = 0; k < 2 * NP; k = k + 1) begin
      shared_view[k]  = shared_reg[k] + ((lands[k] && take_shared_reg[k]) ? 1'b1 : 1'b0);
      reserve_view[k] = reserve_reg[k] || (lands[k] && !take_shared_reg[k]);
      land_error[k]   = lands[k] && !take_shared_reg[k] && reserve_reg[k];
    end
    for (k = 0; k < 2 * NP; k = k + 1) begin
      c = k / NP;
      o = k % NP;
      shared_ok_view[k] = (shared_view[o] + shared_view[NP+o] < SHARED_SLOTS) &&
          (shared_view[k] < cfg_class_limit[c*LIMIT_W+:LIMIT_W]);
    end
    // reserve pointer past the buffer that took the slot, and the eligible
    // buffer nearest to it in rotating order, for the next match
    for (q = 0; q < NQ; q = q + 1) begin
      o = q % NP;
      ptr_view[q*PW+:PW] = (lands[q] && !take_shared_reg[q]) ? out_src[o*PW+:PW] + 1'b1 :
          ptr_reg[q*PW+:PW];
      for (m = 0; m < NP; m = m + 1) begin
        dist_m = m[PW-1:0] - ptr_view[q*PW+:PW];
        pick_view[q*NP+m] = reserve_ok[m*NQ+q] && !granted_ref[m*NQ+q];
        for (k = 0; k < NP; k = k + 1) begin
          dist_k = k[PW-1:0] - ptr_view[q*PW+:PW];
          if (reserve_ok[k*NQ+q] && !granted_ref[k*NQ+q] && dist_k < dist_m)
            pick_view[q*NP+m] = 1'b0;
        end
      end
    end
    // requests as the match of this SC must see them, the reserved slot only
    // for the pick of the previous SC
    for (c = 0; c < 2; c = c + 1) begin
      for (m = 0; m < NP; m = m + 1) begin
        for (o = 0; o < NP; o = o + 1) begin
          req_ref[(c*NP+m)*NP+o] = (cnt_view[m*NQ+c*NP+o] != {CNT_W{1'b0}}) &&
              (shared_ok_view[c*NP+o] ||
               (!reserve_view[c*NP+o] && reserve_ok[m*NQ+c*NP+o] &&
                !granted_ref[m*NQ+c*NP+o] && pick_reg[(c*NP+o)*NP+m]));
        end
      end
    end
    // pass one: high class, and aged low-class heads unless the high-class
    // head of the pair is aged too
    for (m = 0; m < NP; m = m + 1) begin
      for (o = 0; o < NP; o = o + 1) begin
        promote_ref[m*NP+o] = req_ref[(NP+m)*NP+o] && aged_ref[m*NQ+NP+o] &&
            !(req_ref[m*NP+o] && aged_ref[m*NQ+o]);
        pass1_ref[m*NP+o] = req_ref[m*NP+o] || promote_ref[m*NP+o];
      end
    end
    // returns refill the reserve first
    return_error = {NP{1'b0}};
    for (k = 0; k < 2 * NP; k = k + 1) begin
      c = k / NP;
      o = k % NP;
      give_back[k] = cr_valid[o] && (cr_class[o] == c[0]);
      reserve_after[k] = reserve_view[k] && !give_back[k];
      shared_after[k] = shared_view[k] - ((give_back[k] && !reserve_view[k]) ? 1'b1 : 1'b0);
    end
    for (o = 0; o < NP; o = o + 1) begin
      total_out[o] = shared_view[o] + shared_view[NP+o] + reserve_view[o] + reserve_view[NP+o];
    end
  end

  // Slots are returned only while held
  always @(*) begin : env_return
    integer k;
    for (k = 0; k < 2 * NP; k = k + 1) begin
      if (!rst && give_back[k]) assume (reserve_view[k] || shared_view[k] != {LIMIT_W{1'b0}});
    end
  end

  always @(posedge clk) begin : ref_state
    integer m, k;
    if (rst) begin
      for (k = 0; k < NP * NQ; k = k + 1) cnt_reg[k] <= {CNT_W{1'b0}};
      for (k = 0; k < 2 * NP; k = k + 1) shared_reg[k] <= {LIMIT_W{1'b0}};
      reserve_reg     <= {2 * NP{1'b0}};
      cp_seen_reg     <= {NP{1'b0}};
      cp_voq_reg      <= {NP * QW{1'b0}};
      req_ref_reg     <= {NR{1'b0}};
      take_shared_reg <= {2 * NP{1'b0}};
      req_seen_reg    <= 1'b0;
      ptr_reg         <= {NQ * PW{1'b0}};
      pick_reg        <= {NQ * NP{1'b0}};
      pick_used_reg   <= {NQ * NP{1'b0}};
      pass1_ref_reg   <= {NM{1'b0}};
      promote_ref_reg <= {NM{1'b0}};
    end else begin
      for (k = 0; k < 2 * NP; k = k + 1) shared_reg[k] <= shared_after[k];
      reserve_reg <= reserve_after;
      if (sc_start) begin
        for (k = 0; k < NP * NQ; k = k + 1) cnt_reg[k] <= cnt_view[k];
        cp_seen_reg <= cp_valid;
        for (m = 0; m < NP; m = m + 1) cp_voq_reg[m*QW+:QW] <= {cp_class[m], cp_output[m*PW+:PW]};
        req_ref_reg     <= req_ref;
        take_shared_reg <= shared_ok_view;
        req_seen_reg    <= 1'b1;
        ptr_reg         <= ptr_view;
        pick_reg        <= pick_view;
        pick_used_reg   <= pick_reg;
        pass1_ref_reg   <= pass1_ref;
        promote_ref_reg <= promote_ref;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties, checked where a match lands
  // --------------------------------------------------------------------------
  reg [NP-1:0] gnt_valid_reg;
  reg [NP*PW-1:0] gnt_output_reg;
  reg [NP-1:0] gnt_class_reg;
  reg [NP-1:0] out_valid_reg;
  reg [NP*PW-1:0] out_src_reg;
  reg [NP-1:0] out_class_reg;
  reg after_last_reg;
  always @(posedge clk) begin
    after_last_reg <= rst || (phase == 3'd5);
    gnt_valid_reg  <= gnt_valid;
    gnt_output_reg <= gnt_output;
    gnt_class_reg  <= gnt_class;
    out_valid_reg  <= out_valid;
    out_src_reg    <= out_src;
    out_class_reg  <= out_class;
  end

  // credits never exceed the pool
  wire check = !first && !rst;
  wire landed = check && sc_start && req_seen_reg;
  wire held = check && !after_last_reg;

  always @(*) if (held) assert (gnt_valid == gnt_valid_reg);
  always @(*) if (held) assert (gnt_output == gnt_output_reg);
  always @(*) if (held) assert (gnt_class == gnt_class_reg);
  always @(*) if (held) assert (out_valid == out_valid_reg);
  always @(*) if (held) assert (out_src == out_src_reg);
  always @(*) if (held) assert (out_class == out_class_reg);
  always @(*) if (check) assert (land_error == {2 * NP{1'b0}});

  genvar go, gc, gm, gn;
  generate
    for (go = 0; go < NP; go = go + 1) begin : g_pool
      always @(*) if (check) assert (shared_view[go] + shared_view[NP+go] <= SHARED_SLOTS);
      always @(*) if (check) assert (total_out[go] <= SHARED_SLOTS + 2);
      for (gc = 0; gc < 2; gc = gc + 1) begin : g_class
        always @(*)
          if (check && cfg_class_limit[gc*LIMIT_W+:LIMIT_W] <= SHARED_SLOTS)
            assert (shared_view[gc*NP+go] <= cfg_class_limit[gc*LIMIT_W+:LIMIT_W]);
      end
    end

    for (gm = 0; gm < NP; gm = gm + 1) begin : g_mb
      wire [PW-1:0] gout = gnt_output[gm*PW+:PW];
      wire [PW-1:0] mb_code = gm;

      // one-to-one
      for (gn = gm + 1; gn < NP; gn = gn + 1) begin : g_other
        always @(*)
          if (landed && gnt_valid[gm] && gnt_valid[gn])
            assert (gout != gnt_output[gn*PW+:PW]);
      end

      // only requested pairs, so no VOQ count underflows
      always @(*) if (landed && gnt_valid[gm]) assert (req_ref_reg[{gnt_class[gm], mb_code, gout}]);
      always @(*) if (check && !gnt_valid[gm]) assert (!gnt_class[gm]);

      // per-output view is the inverse of the per-buffer match
      always @(*)
        if (landed && gnt_valid[gm])
          assert (out_valid[gout] && out_src[gout*PW+:PW] == mb_code && out_class[gout] == gnt_class[gm]);

      // a grant on a pair with a pass-one request was made in pass one, since
      // pass one is maximal, and takes the low class exactly where promoted
      always @(*)
        if (landed && gnt_valid[gm] && pass1_ref_reg[{mb_code, gout}])
          assert (gnt_class[gm] == promote_ref_reg[{mb_code, gout}]);

      // a reserved slot only for the pick of its match
      always @(*)
        if (landed && gnt_valid[gm] && !take_shared_reg[{gnt_class[gm], gout}])
          assert (pick_used_reg[{gnt_class[gm], gout, mb_code}]);

      // maximal passes
      for (go = 0; go < NP; go = go + 1) begin : g_pair
        wire [PW-1:0] out_code = go;
        wire [PW-1:0] src = out_src[go*PW+:PW];
        always @(*)
          if (landed && pass1_ref_reg[{mb_code, out_code}])
            assert ((gnt_valid[gm] && pass1_ref_reg[{mb_code, gout}]) ||
                    (out_valid[go] && pass1_ref_reg[{src, out_code}]));
        always @(*)
          if (landed && req_ref_reg[(NP+gm)*NP+go])
            assert (gnt_valid[gm] || out_valid[go]);
      end
    end
  endgenerate

  reg [PW:0] gnt_ones;
  reg [PW:0] out_ones;
  always @(*) begin : ones
    integer k;
    gnt_ones = {(PW + 1) {1'b0}};
    out_ones = {(PW + 1) {1'b0}};
    for (k = 0; k < NP; k = k + 1) begin
      gnt_ones = gnt_ones + gnt_valid[k];
      out_ones = out_ones + out_valid[k];
    end
  end
  always @(*) if (landed) assert (gnt_ones == out_ones);

endmodule
