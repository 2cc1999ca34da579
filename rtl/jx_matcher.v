// ============================================================================
// jx_matcher.v : stage-two wavefront matcher with output credits
// ============================================================================

`include "jx_defs.vh"

module jx_matcher (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Configuration, shared-pool limit per class
    input wire [13:0] cfg_class_limit,

    // Copies entering the middle buffers
    input wire [           `JX_NUM_PORTS-1:0] cp_valid,
    input wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] cp_output,
    input wire [           `JX_NUM_PORTS-1:0] cp_class,

    // Head flags, bit mb * NUM_QUEUES + class * NUM_PORTS + output
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] reserve_ok,
    input wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] head_aged,

    // Credit returns from the outputs
    input wire [`JX_NUM_PORTS-1:0] cr_valid,
    input wire [`JX_NUM_PORTS-1:0] cr_class,

    // Match per middle buffer, updated at sc_start and held
    output wire [           `JX_NUM_PORTS-1:0] gnt_valid,
    output wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] gnt_output,
    output wire [           `JX_NUM_PORTS-1:0] gnt_class,

    // The same match per output
    output wire [           `JX_NUM_PORTS-1:0] out_valid,
    output wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] out_src,
    output wire [           `JX_NUM_PORTS-1:0] out_class
);

  // ==========================================================================
  // Widths and pipeline shape
  // ==========================================================================
  localparam integer NP = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;
  localparam integer LIMIT_W = 7;
  localparam integer NM = NP * NP;

  // Two class passes of NP diagonals, spread over phases 1 to 4
  localparam integer STEPS = 2 * NP;
  localparam integer STAGES = 4;
  localparam integer STAGE_STEPS = STEPS / STAGES;

  localparam [LIMIT_W-1:0] SHARED_SLOTS = 7'd126;
  localparam [`JX_PHASE_W-1:0] PHASE_LAST = 3'd5;
  localparam [CNT_W-1:0] COUNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [PW-1:0] PORT_ONE = {{(PW - 1) {1'b0}}, 1'b1};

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
  // Copy sample and VOQ counts
  // ==========================================================================
  // Copies held during SC g-1 are sampled in its phase 0 and counted at the
  // start of SC g, together with the grants of M(g-1).
  reg [     NP-1:0] cp_seen_reg;
  reg [  NP*QW-1:0] cp_voq_reg;
  reg [  CNT_W-1:0] count_reg          [0:NP*NQ-1];

  // Match result, loaded at the end of phase 5 and driven straight out
  reg [     NP-1:0] res_gnt_valid_reg;
  reg [  NP*PW-1:0] res_gnt_output_reg;
  reg [     NP-1:0] res_gnt_class_reg;
  reg [     NP-1:0] res_out_valid_reg;
  reg [  NP*PW-1:0] res_out_src_reg;
  reg [     NP-1:0] res_out_class_reg;
  reg [     NP-1:0] res_out_shared_reg;

  // Credits per output and class
  reg [LIMIT_W-1:0] shared_used_reg    [ 0:2*NP-1];
  reg [   2*NP-1:0] reserve_used_reg;

  // Start diagonal
  reg [     PW-1:0] start_reg;
  reg [     PW-1:0] start_used_reg;

  // Requests of the two passes in rotated output order, bit
  // (pass * NP + mb) * NP + u, and the pass-one pairs that take the low class
  reg [   2*NM-1:0] req_reg;
  reg [     NM-1:0] promote_reg;
  reg [   2*NP-1:0] shared_ok_reg;

  // Reserve pointer and pick per queue
  reg [     PW-1:0] rsv_ptr_reg        [ 0:NQ-1];
  reg [     NP-1:0] rsv_pick_reg       [ 0:NQ-1];

  // ==========================================================================
  // Phase 0: counts and credits as M(g) sees them
  // ==========================================================================
  reg [  NP*NQ-1:0] voq_nonzero;
  reg [  NP*NQ-1:0] voq_inc;
  reg [  NP*NQ-1:0] voq_dec;
  reg [  NP*NQ-1:0] rsv_eligible;
  reg [  NP*NQ-1:0] rsv_ask;
  reg [  NP*NQ-1:0] aged_ok;
  reg [   2*NP-1:0] shared_ok;
  reg [   2*NP-1:0] reserve_free;
  reg [   2*NP-1:0] grant_shared;
  reg [   2*NP-1:0] grant_reserve;
  reg [LIMIT_W-1:0] shared_eff         [ 0:2*NP-1];
  reg [LIMIT_W-1:0] shared_total;
  integer m, v, o, c;

  always @* begin
    for (m = 0; m < NP; m = m + 1) begin
      for (v = 0; v < NQ; v = v + 1) begin
        voq_inc[m*NQ+v] = cp_seen_reg[m] && (cp_voq_reg[m*QW+:QW] == v[QW-1:0]);
        voq_dec[m*NQ+v] = res_gnt_valid_reg[m] &&
            ({res_gnt_class_reg[m], res_gnt_output_reg[m*PW+:PW]} == v[QW-1:0]);
        voq_nonzero[m*NQ+v] = voq_inc[m*NQ+v] || (count_reg[m*NQ+v] > COUNT_ONE) ||
            ((count_reg[m*NQ+v] == COUNT_ONE) && !voq_dec[m*NQ+v]);

        // Head flags without the VOQ just granted, combined before the
        // rotation so that each needs one rotated select
        rsv_eligible[m*NQ+v] = reserve_ok[m*NQ+v] && !voq_dec[m*NQ+v];
        rsv_ask[m*NQ+v] = rsv_eligible[m*NQ+v] && rsv_pick_reg[v][m];
        aged_ok[m*NQ+v] = head_aged[m*NQ+v] && !voq_dec[m*NQ+v];
      end
    end

    for (o = 0; o < NP; o = o + 1) begin
      for (c = 0; c < 2; c = c + 1) begin
        grant_shared[c*NP+o] = res_out_valid_reg[o] && (res_out_class_reg[o] == c[0]) &&
            res_out_shared_reg[o];
        grant_reserve[c*NP+o] = res_out_valid_reg[o] && (res_out_class_reg[o] == c[0]) &&
            !res_out_shared_reg[o];
        shared_eff[c*NP+o] = shared_used_reg[c*NP+o] + {{(LIMIT_W - 1) {1'b0}}, grant_shared[c*NP+o]};
        reserve_free[c*NP+o] = !reserve_used_reg[c*NP+o] && !grant_reserve[c*NP+o];
      end
      shared_total = shared_eff[o] + shared_eff[NP+o];
      for (c = 0; c < 2; c = c + 1) begin
        shared_ok[c*NP+o] = (shared_total < SHARED_SLOTS) &&
            (shared_eff[c*NP+o] < cfg_class_limit[c*LIMIT_W+:LIMIT_W]);
      end
    end
  end

  // Copy VOQ index per buffer
  reg [NP*QW-1:0] cp_voq;
  always @* begin
    for (m = 0; m < NP; m = m + 1) cp_voq[m*QW+:QW] = {cp_class[m], cp_output[m*PW+:PW]};
  end

  // Requests rotated by the start diagonal, so the wavefront wiring is fixed
  reg [2*NM-1:0] req_next;
  reg [2*NM-1:0] aged_rot;
  reg [  PW-1:0] out_rot;
  integer u, ro;
  always @* begin
    for (c = 0; c < 2; c = c + 1) begin
      for (m = 0; m < NP; m = m + 1) begin
        for (u = 0; u < NP; u = u + 1) begin
          out_rot = u[PW-1:0] + start_reg;
          ro = {{(32 - PW) {1'b0}}, out_rot};
          req_next[(c*NP+m)*NP+u] = voq_nonzero[m*NQ+c*NP+ro] &&
              (shared_ok[c*NP+ro] || (reserve_free[c*NP+ro] && rsv_ask[m*NQ+c*NP+ro]));
          aged_rot[(c*NP+m)*NP+u] = aged_ok[m*NQ+c*NP+ro];
        end
      end
    end
  end

  // Aged low-class heads join pass one. A pair whose heads are both aged
  // keeps the high class.
  reg [  NM-1:0] promote_next;
  reg [2*NM-1:0] pass_req;
  always @* begin
    for (m = 0; m < NP; m = m + 1) begin
      for (u = 0; u < NP; u = u + 1) begin
        promote_next[m*NP+u] = req_next[(NP+m)*NP+u] && aged_rot[(NP+m)*NP+u] &&
            !(req_next[m*NP+u] && aged_rot[m*NP+u]);
      end
    end
    pass_req = {req_next[2*NM-1:NM], req_next[NM-1:0] | promote_next};
  end

  // ==========================================================================
  // Phase 0: reserve pick
  // ==========================================================================
  // The pointer of a reserved slot moves past the buffer that was granted it.
  // The first eligible buffer from the pointer on becomes the pick, and only
  // the pick may request the slot in the next match. The search therefore
  // runs beside the requests and adds one AND to their path.
  reg     [NQ*PW-1:0] rsv_ptr_next;
  reg     [NQ*NP-1:0] rsv_pick_next;
  reg     [   NP-1:0] rsv_first_upper;
  reg     [   NP-1:0] rsv_first_any;
  reg     [   PW-1:0] rsv_after;
  reg                 rsv_upper;
  reg                 rsv_seen_upper;
  reg                 rsv_seen_any;
  integer             q;
  always @* begin
    for (q = 0; q < NQ; q = q + 1) begin
      rsv_after = res_out_src_reg[(q%NP)*PW+:PW] + PORT_ONE;
      rsv_ptr_next[q*PW+:PW] = grant_reserve[q] ? rsv_after : rsv_ptr_reg[q];

      // First eligible buffer at or above the pointer, else from buffer 0
      rsv_seen_upper = 1'b0;
      rsv_seen_any = 1'b0;
      for (m = 0; m < NP; m = m + 1) begin
        rsv_upper = rsv_eligible[m*NQ+q] && (m[PW-1:0] >= rsv_ptr_next[q*PW+:PW]);
        rsv_first_upper[m] = rsv_upper && !rsv_seen_upper;
        rsv_first_any[m] = rsv_eligible[m*NQ+q] && !rsv_seen_any;
        rsv_seen_upper = rsv_seen_upper || rsv_upper;
        rsv_seen_any = rsv_seen_any || rsv_eligible[m*NQ+q];
      end
      rsv_pick_next[q*NP+:NP] = rsv_seen_upper ? rsv_first_upper : rsv_first_any;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (q = 0; q < NQ; q = q + 1) begin
        rsv_ptr_reg[q]  <= {PW{1'b0}};
        rsv_pick_reg[q] <= {NP{1'b0}};
      end
    end else if (sc_start) begin
      for (q = 0; q < NQ; q = q + 1) begin
        rsv_ptr_reg[q]  <= rsv_ptr_next[q*PW+:PW];
        rsv_pick_reg[q] <= rsv_pick_next[q*NP+:NP];
      end
    end
  end

  // ==========================================================================
  // Phases 1 to 4: wavefront
  // ==========================================================================
  // Step t runs diagonal t mod NP of pass t / NP. Buffer m meets rotated
  // output (m + diagonal) mod NP.
  wire [   NP-1:0] mb_free     [   0:STEPS];
  wire [   NP-1:0] out_free    [   0:STEPS];
  wire [NP*PW-1:0] mb_diag     [   0:STEPS];
  wire [   NP-1:0] mb_class    [   0:STEPS];

  reg  [   NP-1:0] mb_free_reg [0:STAGES-1];
  reg  [   NP-1:0] out_free_reg[0:STAGES-1];
  reg  [NP*PW-1:0] mb_diag_reg [0:STAGES-1];
  reg  [   NP-1:0] mb_class_reg[0:STAGES-1];

  assign mb_free[0]  = {NP{1'b1}};
  assign out_free[0] = {NP{1'b1}};
  assign mb_diag[0]  = {(NP * PW) {1'b0}};
  assign mb_class[0] = {NP{1'b0}};

  genvar gt, gm;
  generate
    for (gt = 0; gt < STEPS; gt = gt + 1) begin : g_step
      localparam integer STEP_PASS = gt / NP;
      localparam integer DIAG = gt % NP;
      localparam [PW-1:0] DIAG_CODE = DIAG[PW-1:0];

      // Step input from the previous step or from a stage register
      wire [   NP-1:0] mb_free_in;
      wire [   NP-1:0] out_free_in;
      wire [NP*PW-1:0] mb_diag_in;
      wire [   NP-1:0] mb_class_in;
      wire [   NP-1:0] hit;

      if ((gt % STAGE_STEPS == 0) && (gt != 0)) begin : g_from_reg
        assign mb_free_in  = mb_free_reg[gt/STAGE_STEPS-1];
        assign out_free_in = out_free_reg[gt/STAGE_STEPS-1];
        assign mb_diag_in  = mb_diag_reg[gt/STAGE_STEPS-1];
        assign mb_class_in = mb_class_reg[gt/STAGE_STEPS-1];
      end else begin : g_from_step
        assign mb_free_in  = mb_free[gt];
        assign out_free_in = out_free[gt];
        assign mb_diag_in  = mb_diag[gt];
        assign mb_class_in = mb_class[gt];
      end

      for (gm = 0; gm < NP; gm = gm + 1) begin : g_pair
        localparam integer U = (gm + DIAG) % NP;
        assign hit[gm] = req_reg[(STEP_PASS*NP+gm)*NP+U] && mb_free_in[gm] && out_free_in[U];
        assign mb_free[gt+1][gm] = mb_free_in[gm] && !hit[gm];
        assign out_free[gt+1][U] = out_free_in[U] && !hit[gm];
        assign mb_diag[gt+1][gm*PW+:PW] = mb_diag_in[gm*PW+:PW] | ({PW{hit[gm]}} & DIAG_CODE);
        assign mb_class[gt+1][gm] = mb_class_in[gm] ||
            (hit[gm] && ((STEP_PASS == 1) || promote_reg[gm*NP+U]));
      end
    end
  endgenerate

  // Stage registers
  genvar gs;
  generate
    for (gs = 0; gs < STAGES; gs = gs + 1) begin : g_stage
      localparam [`JX_PHASE_W-1:0] STAGE_PHASE = gs + 1;
      always @(posedge clk) begin
        if (rst) begin
          mb_free_reg[gs]  <= {NP{1'b1}};
          out_free_reg[gs] <= {NP{1'b1}};
          mb_diag_reg[gs]  <= {(NP * PW) {1'b0}};
          mb_class_reg[gs] <= {NP{1'b0}};
        end else if (sc_phase == STAGE_PHASE) begin
          mb_free_reg[gs]  <= mb_free[(gs+1)*STAGE_STEPS];
          out_free_reg[gs] <= out_free[(gs+1)*STAGE_STEPS];
          mb_diag_reg[gs]  <= mb_diag[(gs+1)*STAGE_STEPS];
          mb_class_reg[gs] <= mb_class[(gs+1)*STAGE_STEPS];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Phase 5: match per buffer and per output
  // ==========================================================================
  wire [   NP-1:0] fin_free = mb_free_reg[STAGES-1];
  wire [NP*PW-1:0] fin_diag = mb_diag_reg[STAGES-1];
  wire [   NP-1:0] fin_class = mb_class_reg[STAGES-1];

  reg  [   NP-1:0] gnt_valid_next;
  reg  [NP*PW-1:0] gnt_output_next;
  reg  [   NP-1:0] out_valid_next;
  reg  [NP*PW-1:0] out_src_next;
  reg  [   NP-1:0] out_class_next;
  reg  [   NP-1:0] out_shared_next;
  reg  [   PW-1:0] mb_code;

  always @* begin
    gnt_valid_next  = ~fin_free;
    out_valid_next  = {NP{1'b0}};
    out_src_next    = {(NP * PW) {1'b0}};
    out_class_next  = {NP{1'b0}};
    out_shared_next = {NP{1'b0}};
    for (m = 0; m < NP; m = m + 1) begin
      mb_code = m[PW-1:0];
      gnt_output_next[m*PW+:PW] = mb_code + fin_diag[m*PW+:PW] + start_used_reg;
    end
    for (o = 0; o < NP; o = o + 1) begin
      for (m = 0; m < NP; m = m + 1) begin
        mb_code = m[PW-1:0];
        if (gnt_valid_next[m] && (gnt_output_next[m*PW+:PW] == o[PW-1:0])) begin
          out_valid_next[o]      = 1'b1;
          out_src_next[o*PW+:PW] = out_src_next[o*PW+:PW] | mb_code;
          out_class_next[o]      = out_class_next[o] | fin_class[m];
        end
      end
      out_shared_next[o] = out_class_next[o] ? shared_ok_reg[NP+o] : shared_ok_reg[o];
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  (* keep *)
  wire [PW-1:0] start_next = start_reg + {{(PW - 1) {1'b0}}, sc_start};

  always @(posedge clk) begin
    if (rst) begin
      cp_seen_reg        <= {NP{1'b0}};
      cp_voq_reg         <= {(NP * QW) {1'b0}};
      res_gnt_valid_reg  <= {NP{1'b0}};
      res_gnt_output_reg <= {(NP * PW) {1'b0}};
      res_gnt_class_reg  <= {NP{1'b0}};
      res_out_valid_reg  <= {NP{1'b0}};
      res_out_src_reg    <= {(NP * PW) {1'b0}};
      res_out_class_reg  <= {NP{1'b0}};
      res_out_shared_reg <= {NP{1'b0}};
      start_reg          <= {PW{1'b0}};
      start_used_reg     <= {PW{1'b0}};
      req_reg            <= {(2 * NM) {1'b0}};
      promote_reg        <= {NM{1'b0}};
      shared_ok_reg      <= {(2 * NP) {1'b0}};
    end else begin
      start_reg <= start_next;
      if (sc_start) begin
        cp_seen_reg    <= cp_valid;
        cp_voq_reg     <= cp_voq;
        start_used_reg <= start_reg;
        req_reg        <= pass_req;
        promote_reg    <= promote_next;
        shared_ok_reg  <= shared_ok;
      end
      if (sc_phase == PHASE_LAST) begin
        res_gnt_valid_reg  <= gnt_valid_next;
        res_gnt_output_reg <= gnt_output_next;
        res_gnt_class_reg  <= fin_class & gnt_valid_next;
        res_out_valid_reg  <= out_valid_next;
        res_out_src_reg    <= out_src_next;
        res_out_class_reg  <= out_class_next;
        res_out_shared_reg <= out_shared_next;
      end
    end
  end

  // VOQ counts net of grants
  // The next values of the counters are kept as nets of their own, so that
  // synthesis applies the reset after them. Folded into the count logic, the
  // reset reached some flops only through Q & ~Q, which stays X in a netlist
  // simulation that starts from an unknown state.
  (* keep *)
  reg     [NP*NQ*CNT_W-1:0] count_next;
  reg     [      CNT_W-1:0] count_step;
  integer                   k;

  always @* begin
    for (k = 0; k < NP * NQ; k = k + 1) begin
      count_step = {{(CNT_W - 1) {voq_dec[k] && !voq_inc[k]}}, voq_inc[k] != voq_dec[k]};
      count_next[k*CNT_W+:CNT_W] = count_reg[k] + (sc_start ? count_step : {CNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (k = 0; k < NP * NQ; k = k + 1) count_reg[k] <= {CNT_W{1'b0}};
    end else begin
      for (k = 0; k < NP * NQ; k = k + 1) count_reg[k] <= count_next[k*CNT_W+:CNT_W];
    end
  end

  // Credits: grants of M(g-1) land at the start of SC g, ahead of any return
  // in that cycle.
  reg [LIMIT_W-1:0] shared_granted  [0:2*NP-1];
  reg [   2*NP-1:0] reserve_granted;
  (* keep *)
  reg [2*NP*LIMIT_W-1:0] shared_next;
  (* keep *)
  reg [   2*NP-1:0] reserve_next;
  reg [   2*NP-1:0] credit_back;
  always @* begin
    for (k = 0; k < 2 * NP; k = k + 1) begin
      credit_back[k] = cr_valid[k%NP] && (cr_class[k%NP] == (k >= NP));
      shared_granted[k] = shared_used_reg[k] + {{(LIMIT_W - 1) {1'b0}}, sc_start && grant_shared[k]};
      reserve_granted[k] = reserve_used_reg[k] || (sc_start && grant_reserve[k]);
      reserve_next[k] = reserve_granted[k] && !credit_back[k];
      shared_next[k*LIMIT_W+:LIMIT_W] = shared_granted[k] -
          {{(LIMIT_W - 1) {1'b0}}, credit_back[k] && !reserve_granted[k]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reserve_used_reg <= {(2 * NP) {1'b0}};
      for (k = 0; k < 2 * NP; k = k + 1) shared_used_reg[k] <= {LIMIT_W{1'b0}};
    end else begin
      reserve_used_reg <= reserve_next;
      for (k = 0; k < 2 * NP; k = k + 1) shared_used_reg[k] <= shared_next[k*LIMIT_W+:LIMIT_W];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // The match is driven from the result registers, which keeps the ports
  // off sc_start. A stretched SC therefore shows the next match in its idle
  // cycles, like the copy fields of the allocator.
  assign gnt_valid  = res_gnt_valid_reg;
  assign gnt_output = res_gnt_output_reg;
  assign gnt_class  = res_gnt_class_reg;
  assign out_valid  = res_out_valid_reg;
  assign out_src    = res_out_src_reg;
  assign out_class  = res_out_class_reg;

endmodule
