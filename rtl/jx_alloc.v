// ============================================================================
// jx_alloc.v : middle-buffer allocator, sequence stamps and copy crossbar
// ============================================================================

`include "jx_defs.vh"

module jx_alloc (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Decision from the copy selector
    input wire [            `JX_NUM_PORTS-1:0] dec_valid,
    input wire [`JX_NUM_PORTS*`JX_QUEUE_W-1:0] dec_queue,
    input wire [  `JX_NUM_PORTS*`JX_FCN_W-1:0] dec_offset,
    input wire [               `JX_PORT_W-1:0] dec_ptr,
    input wire [            `JX_NUM_PORTS-1:0] dec_avail,
    input wire [                `JX_FCN_W-1:0] dec_total,

    // Head fanouts from the input buffer managers
    input wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0] head_fanout,

    // Cell words from the input buffer managers
    input wire [           `JX_NUM_PORTS-1:0] ib_word_valid,
    input wire [`JX_NUM_PORTS*`JX_WORD_W-1:0] ib_word,
    input wire [           `JX_NUM_PORTS-1:0] ib_word_poison,

    // Copies to the middle buffers, one per buffer
    output wire [           `JX_NUM_PORTS-1:0] cp_valid,
    output wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] cp_output,
    output wire [           `JX_NUM_PORTS-1:0] cp_class,
    output wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] cp_input,
    output wire [ `JX_NUM_PORTS*`JX_SEQ_W-1:0] cp_seq,
    output wire [           `JX_NUM_PORTS-1:0] cp_word_valid,
    output wire [`JX_NUM_PORTS*`JX_WORD_W-1:0] cp_word,
    output wire [           `JX_NUM_PORTS-1:0] cp_word_poison,

    // Reserved buffers left without a copy
    output wire [`JX_NUM_PORTS-1:0] alloc_unused
);

  // --------------------------------------------------------------------------
  // Sizes and phases
  // --------------------------------------------------------------------------
  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer FW = `JX_FCN_W;
  localparam integer SW = `JX_SEQ_W;
  localparam integer WW = `JX_WORD_W;
  // Rank and end-of-range values reach 2 * NUM_PORTS
  localparam integer RW = FW + 1;
  localparam integer LEVELS = PW;
  localparam integer LEVELS_FIRST = (PW + 1) / 2;
  localparam integer NCTR = P * P * 2;

  localparam [`JX_PHASE_W-1:0] PHASE_ROTATE = 3'd0;
  localparam [`JX_PHASE_W-1:0] PHASE_PREFIX = 3'd1;
  localparam [`JX_PHASE_W-1:0] PHASE_RANK = 3'd2;
  localparam [`JX_PHASE_W-1:0] PHASE_OWNER = 3'd3;
  localparam [`JX_PHASE_W-1:0] PHASE_ROUTE = 3'd4;
  localparam [`JX_PHASE_W-1:0] PHASE_ISSUE = 3'd5;

  // --------------------------------------------------------------------------
  // Phase register
  // --------------------------------------------------------------------------
  wire [`JX_PHASE_W-1:0] sc_phase;
  wire                   sc_start_unused;
  wire                   sc_second_unused;
  wire                   slot_start_unused;

  jx_sc_grid u_grid (
      .clk           (clk),
      .rst           (rst),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .sc_phase      (sc_phase),
      .sc_start      (sc_start_unused),
      .sc_second     (sc_second_unused),
      .slot_start    (slot_start_unused)
  );

  integer i;
  integer j;
  integer m;
  integer o;
  integer k;

  // --------------------------------------------------------------------------
  // Decision fields
  // --------------------------------------------------------------------------
  reg [RW-1:0] offset_of[0:P-1];
  reg [RW-1:0] end_of   [0:P-1];
  reg [ P-1:0] class_vec;

  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      offset_of[i] = {1'b0, dec_offset[i*FW+:FW]};
      end_of[i]    = offset_of[i] + {{(RW - QW + 1) {1'b0}}, dec_queue[i*QW+:QW-1]} + 1'b1;
      class_vec[i] = dec_queue[i*QW+QW-1];
    end
  end

  // --------------------------------------------------------------------------
  // Phase 0: rotate the available mask to the pointer, first prefix levels
  // --------------------------------------------------------------------------
  reg [ P-1:0] rot_avail_reg;
  reg [RW-1:0] part_reg      [0:P-1];
  reg [PW-1:0] rot_from;
  reg [ P-1:0] rot_avail;
  reg [RW-1:0] sum_a         [0:P-1];
  reg [RW-1:0] tmp_a         [0:P-1];

  always @* begin
    for (j = 0; j < P; j = j + 1) begin
      rot_from     = j[PW-1:0] + dec_ptr;
      rot_avail[j] = dec_avail[rot_from];
    end
    for (j = 0; j < P; j = j + 1) sum_a[j] = {{(RW - 1) {1'b0}}, rot_avail[j]};
    for (k = 0; k < LEVELS_FIRST; k = k + 1) begin
      for (j = 0; j < P; j = j + 1) begin
        tmp_a[j] = sum_a[j];
        if (j >= (1 << k)) tmp_a[j] = sum_a[j] + sum_a[j-(1<<k)];
      end
      for (j = 0; j < P; j = j + 1) sum_a[j] = tmp_a[j];
    end
  end

  always @(posedge clk) begin
    if (sc_phase == PHASE_ROTATE) begin
      rot_avail_reg <= rot_avail;
      for (j = 0; j < P; j = j + 1) part_reg[j] <= sum_a[j];
    end
  end

  // --------------------------------------------------------------------------
  // Phase 1: remaining prefix levels, rank in rotated order
  // --------------------------------------------------------------------------
  reg [RW-1:0] rank_rot_reg[0:P-1];
  reg [RW-1:0] sum_b       [0:P-1];
  reg [RW-1:0] tmp_b       [0:P-1];

  always @* begin
    for (j = 0; j < P; j = j + 1) sum_b[j] = part_reg[j];
    for (k = LEVELS_FIRST; k < LEVELS; k = k + 1) begin
      for (j = 0; j < P; j = j + 1) begin
        tmp_b[j] = sum_b[j];
        if (j >= (1 << k)) tmp_b[j] = sum_b[j] + sum_b[j-(1<<k)];
      end
      for (j = 0; j < P; j = j + 1) sum_b[j] = tmp_b[j];
    end
  end

  always @(posedge clk) begin
    if (sc_phase == PHASE_PREFIX) begin
      for (j = 0; j < P; j = j + 1)
      rank_rot_reg[j] <= sum_b[j] - {{(RW - 1) {1'b0}}, rot_avail_reg[j]};
    end
  end

  // --------------------------------------------------------------------------
  // Phase 2: rank per buffer, reserved mask, fanout prefix counts
  // --------------------------------------------------------------------------
  // pc[i][o] numbers the set bits of input i's fanout, so output o is copy
  // pc[i][o] of that cell.
  reg [RW-1:0] rank_reg  [  0:P-1];
  reg [ P-1:0] resv_reg;
  reg [ P-1:0] fanout_reg[  0:P-1];
  reg [PW-1:0] pc_reg    [0:P*P-1];
  reg [PW-1:0] rot_index;
  reg [RW-1:0] sum_f     [  0:P-1];
  reg [RW-1:0] tmp_f     [  0:P-1];
  reg [PW-1:0] pc_next   [0:P*P-1];

  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      for (o = 0; o < P; o = o + 1) sum_f[o] = {{(RW - 1) {1'b0}}, head_fanout[i*P+o]};
      for (k = 0; k < LEVELS; k = k + 1) begin
        for (o = 0; o < P; o = o + 1) begin
          tmp_f[o] = sum_f[o];
          if (o >= (1 << k)) tmp_f[o] = sum_f[o] + sum_f[o-(1<<k)];
        end
        for (o = 0; o < P; o = o + 1) sum_f[o] = tmp_f[o];
      end
      for (o = 0; o < P; o = o + 1) begin
        pc_next[i*P+o] = sum_f[o][PW-1:0] - {{(PW - 1) {1'b0}}, head_fanout[i*P+o]};
      end
    end
  end

  reg [RW-1:0] rank_next [0:P-1];
  reg [ P-1:0] resv_next;

  always @* begin
    for (m = 0; m < P; m = m + 1) begin
      rot_index    = m[PW-1:0] - dec_ptr;
      rank_next[m] = rank_rot_reg[rot_index];
      resv_next[m] = dec_avail[m] && (rank_rot_reg[rot_index] < {1'b0, dec_total});
    end
  end

  always @(posedge clk) begin
    if (sc_phase == PHASE_RANK) begin
      resv_reg <= resv_next;
      for (m = 0; m < P; m = m + 1) rank_reg[m] <= rank_next[m];
      for (i = 0; i < P; i = i + 1) fanout_reg[i] <= head_fanout[i*P+:P];
      for (j = 0; j < P * P; j = j + 1) pc_reg[j] <= pc_next[j];
    end
  end

  // --------------------------------------------------------------------------
  // Phase 3: owner input and copy number per buffer
  // --------------------------------------------------------------------------
  reg [ P-1:0] owner_reg [0:P-1];
  reg [PW-1:0] copy_reg  [0:P-1];
  reg [ P-1:0] owner_next[0:P-1];
  reg [PW-1:0] copy_next [0:P-1];
  reg [PW-1:0] diff;

  always @* begin
    for (m = 0; m < P; m = m + 1) begin
      owner_next[m] = {P{1'b0}};
      copy_next[m]  = {PW{1'b0}};
      for (i = 0; i < P; i = i + 1) begin
        owner_next[m][i] = resv_reg[m] && dec_valid[i] && (rank_reg[m] >= offset_of[i]) &&
            (rank_reg[m] < end_of[i]);
        diff = rank_reg[m][PW-1:0] - offset_of[i][PW-1:0];
        copy_next[m] = copy_next[m] | ({PW{owner_next[m][i]}} & diff);
      end
    end
  end

  always @(posedge clk) begin
    if (sc_phase == PHASE_OWNER) begin
      for (m = 0; m < P; m = m + 1) begin
        owner_reg[m] <= owner_next[m];
        copy_reg[m]  <= copy_next[m];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Phase 4: output per buffer
  // --------------------------------------------------------------------------
  reg  [  P-1:0] route_reg  [0:P-1];
  wire [P*P-1:0] route_flat;
  reg            primed_reg;

  genvar gm;
  generate
    for (gm = 0; gm < P; gm = gm + 1) begin : g_route
      reg     [ P-1:0] fan_pick;
      reg     [PW-1:0] pc_pick   [0:P-1];
      reg     [ P-1:0] route_row;
      integer          ri;
      integer          ro;

      always @* begin
        fan_pick = {P{1'b0}};
        for (ro = 0; ro < P; ro = ro + 1) pc_pick[ro] = {PW{1'b0}};
        for (ri = 0; ri < P; ri = ri + 1) begin
          fan_pick = fan_pick | ({P{owner_reg[gm][ri]}} & fanout_reg[ri]);
          for (ro = 0; ro < P; ro = ro + 1)
          pc_pick[ro] = pc_pick[ro] | ({PW{owner_reg[gm][ri]}} & pc_reg[ri*P+ro]);
        end
        for (ro = 0; ro < P; ro = ro + 1)
        route_row[ro] = fan_pick[ro] && (pc_pick[ro] == copy_reg[gm]);
      end

      assign route_flat[gm*P+:P] = route_row;
    end
  endgenerate

  always @(posedge clk) begin
    if (sc_phase == PHASE_ROUTE) begin
      for (m = 0; m < P; m = m + 1) route_reg[m] <= route_flat[m*P+:P];
    end
  end

  // The issue stage waits for one full pass of the pipeline after reset
  always @(posedge clk) begin
    if (rst) primed_reg <= 1'b0;
    else if (sc_phase == PHASE_ROUTE) primed_reg <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Sequence counters, one per (input, output, class)
  // --------------------------------------------------------------------------
  // The counters are one flat vector, and the class picks between two fixed
  // counters. As an array of 512 words the flow takes them for a 6,144-bit
  // memory, over its limit for flops, though a RAM cannot make 256
  // increments in one cycle.
  reg [NCTR*SW-1:0] seq_reg;
  reg [P-1:0] placed[0:P-1];
  reg [SW-1:0] seq_pick[0:P*P-1];

  always @* begin
    for (i = 0; i < P; i = i + 1) begin
      placed[i] = {P{1'b0}};
      for (m = 0; m < P; m = m + 1) placed[i] = placed[i] | ({P{owner_reg[m][i]}} & route_reg[m]);
      for (o = 0; o < P; o = o + 1)
      seq_pick[i*P+o] = class_vec[i] ? seq_reg[((i*P+o)*2+1)*SW+:SW] : seq_reg[(i*P+o)*2*SW+:SW];
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < P; i = i + 1) begin
      for (o = 0; o < P; o = o + 1) begin
        for (k = 0; k < 2; k = k + 1) begin
          if (rst) seq_reg[((i*P+o)*2+k)*SW+:SW] <= {SW{1'b0}};
          else if (primed_reg && (sc_phase == PHASE_ISSUE) && placed[i][o] && (class_vec[i] == k[0]))
            seq_reg[((i*P+o)*2+k)*SW+:SW] <= seq_reg[((i*P+o)*2+k)*SW+:SW] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Phase 5: copy descriptors, held through the copy cycle
  // --------------------------------------------------------------------------
  // Loading in phase 5 rather than at the next sc_start makes the copy
  // fields visible in the first cycle of the copy cycle, and also in the
  // idle phases of a stretched cycle, where no unit samples them.
  reg  [   P-1:0] cp_valid_reg;
  reg  [P*PW-1:0] cp_output_reg;
  reg  [   P-1:0] cp_class_reg;
  reg  [P*PW-1:0] cp_input_reg;
  reg  [P*SW-1:0] cp_seq_reg;
  reg  [   P-1:0] unused_reg;
  reg  [   P-1:0] source_reg                        [0:P-1];

  wire            issue = (sc_phase == PHASE_ISSUE);

  always @(posedge clk) begin
    if (rst) begin
      cp_valid_reg <= {P{1'b0}};
      unused_reg   <= {P{1'b0}};
      for (m = 0; m < P; m = m + 1) source_reg[m] <= {P{1'b0}};
    end else if (issue) begin
      for (m = 0; m < P; m = m + 1) begin
        cp_valid_reg[m] <= primed_reg && (|route_reg[m]);
        unused_reg[m]   <= primed_reg && resv_reg[m] && !(|route_reg[m]);
        source_reg[m]   <= (primed_reg && (|route_reg[m])) ? owner_reg[m] : {P{1'b0}};
      end
    end
  end

  wire [P*PW-1:0] out_next;
  wire [P*PW-1:0] in_next;
  wire [   P-1:0] class_next;
  wire [P*SW-1:0] seq_next;

  generate
    for (gm = 0; gm < P; gm = gm + 1) begin : g_issue
      reg     [PW-1:0] out_index;
      reg     [PW-1:0] in_index;
      reg     [SW-1:0] seq_now;
      integer          si;
      integer          so;

      always @* begin
        out_index = {PW{1'b0}};
        in_index  = {PW{1'b0}};
        seq_now   = {SW{1'b0}};
        for (so = 0; so < P; so = so + 1) begin
          if (route_reg[gm][so]) out_index = out_index | so[PW-1:0];
        end
        for (si = 0; si < P; si = si + 1) begin
          if (owner_reg[gm][si]) in_index = in_index | si[PW-1:0];
          for (so = 0; so < P; so = so + 1) begin
            if (owner_reg[gm][si] && route_reg[gm][so]) seq_now = seq_now | seq_pick[si*P+so];
          end
        end
      end

      assign out_next[gm*PW+:PW] = out_index;
      assign in_next[gm*PW+:PW]  = in_index;
      assign class_next[gm]      = |(owner_reg[gm] & class_vec);
      assign seq_next[gm*SW+:SW] = seq_now;
    end
  endgenerate

  always @(posedge clk) begin
    if (issue) begin
      cp_output_reg <= out_next;
      cp_input_reg  <= in_next;
      cp_class_reg  <= class_next;
      cp_seq_reg    <= seq_next;
    end
  end

  assign cp_valid     = cp_valid_reg;
  assign cp_output    = cp_output_reg;
  assign cp_class     = cp_class_reg;
  assign cp_input     = cp_input_reg;
  assign cp_seq       = cp_seq_reg;
  assign alloc_unused = unused_reg;

  // --------------------------------------------------------------------------
  // Copy crossbar
  // --------------------------------------------------------------------------
  reg [P-1:0] word_valid_reg;
  reg [P*WW-1:0] word_reg;
  reg [P-1:0] word_poison_reg;
  reg [WW-1:0] word_pick;

  always @(posedge clk) begin
    if (rst) word_valid_reg <= {P{1'b0}};
    else begin
      for (m = 0; m < P; m = m + 1) word_valid_reg[m] <= |(source_reg[m] & ib_word_valid);
    end
  end

  reg [P*WW-1:0] word_next;
  reg [   P-1:0] poison_next;

  always @* begin
    for (m = 0; m < P; m = m + 1) begin
      word_pick = {WW{1'b0}};
      for (i = 0; i < P; i = i + 1)
      word_pick = word_pick | ({WW{source_reg[m][i]}} & ib_word[i*WW+:WW]);
      word_next[m*WW+:WW] = word_pick;
      poison_next[m]      = |(source_reg[m] & ib_word_poison);
    end
  end

  always @(posedge clk) begin
    word_reg        <= word_next;
    word_poison_reg <= poison_next;
  end

  assign cp_word_valid  = word_valid_reg;
  assign cp_word        = word_reg;
  assign cp_word_poison = word_poison_reg;

endmodule
