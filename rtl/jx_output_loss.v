// ============================================================================
// jx_output_loss.v : loss timers and middle-buffer drains of an output
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_output_loss #(
    parameter integer TIMER_W = 16
) (
    input wire clk,
    input wire rst,
    input wire sc_start,

    // Configuration
    input wire [TIMER_W-1:0] cfg_loss_timeout,

    // Match of this output and the filing of its copy
    input wire                  in_valid,
    input wire [`JX_PORT_W-1:0] in_src,
    input wire                  in_class,
    input wire                  file,
    input wire                  skip_hold,

    // Copies written into the middle buffers for this output, bit per buffer
    input wire [`JX_NUM_PORTS-1:0] mb_cp_valid,
    input wire [`JX_NUM_PORTS-1:0] mb_cp_class,

    // Broadcast pair when read, on the bus and answered
    input wire [                     `JX_PORT_W:0] bc_issue_pair,
    input wire [                     `JX_PORT_W:0] bc_out_pair,
    input wire                                     bc_answer_valid,
    input wire [                     `JX_PORT_W:0] bc_answer_pair,
    input wire [                `JX_NUM_PORTS-1:0] head_ahead,
    input wire [                `JX_NUM_PORTS-1:0] head_known,
    input wire [    `JX_NUM_PORTS*`JX_STAMP_W-1:0] head_stamp,
    input wire [`JX_NUM_PORTS*`JX_EPOCH_AGE_W-1:0] head_age,

    // Resequencer state, bit per pair
    input wire [2*`JX_NUM_PORTS-1:0] step_in,
    input wire [2*`JX_NUM_PORTS-1:0] held_any,
    input wire [2*`JX_NUM_PORTS-1:0] pend,
    input wire                       s1_valid,
    input wire [       `JX_PORT_W:0] s1_pair,
    input wire                       s2_valid,
    input wire [       `JX_PORT_W:0] s2_pair,

    // Lost copies, from anonymous tokens and late copies
    input wire                lost_add,
    input wire [`JX_PORT_W:0] lost_pair,

    // Class counts and epoch ticks of this output, bit per class
    output wire [2*`JX_STAMP_W-1:0] order_count,
    output wire [              1:0] order_tick,

    // Skip of the expected number, at most one pair per cycle
    output wire [2*`JX_NUM_PORTS-1:0] fire_hot,
    output wire                       fire_any
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer PAIRS = 2 * P;
  localparam integer PAIR_W = PW + 1;
  localparam integer NW = `JX_CELL_CNT_W;
  localparam integer STAMP_W = `JX_STAMP_W;
  localparam integer AGE_W = `JX_EPOCH_AGE_W;
  localparam integer EPOCH_W = `JX_EPOCH_W;
  localparam [AGE_W-1:0] AGE_OLD = {AGE_W{1'b1}};
  // Age differences of the order compare
  localparam [AGE_W:0] AGE_GAP = 2;
  localparam [AGE_W:0] AGE_NEAR_POS = 1;
  localparam [AGE_W:0] AGE_NEAR_NEG = {(AGE_W + 1) {1'b1}};
  // Candidates of the head search left after the answer cycle
  localparam integer HALF = P / 2;
  // One set per (class, middle buffer), index class * P + buffer
  localparam integer SETS = 2 * P;

  // The timeout covers at least four broadcast rounds, so every VOQ head of
  // the class has been compared with the current expected number.
  localparam integer TIMEOUT_MIN_INT = 8 * P;
  localparam [TIMER_W-1:0] TIMEOUT_MIN = TIMEOUT_MIN_INT[TIMER_W-1:0];


  // ==========================================================================
  // Pair status
  // ==========================================================================
  reg     [   NW-1:0] lost_reg                  [0:PAIRS-1];
  reg     [PAIRS-1:0] ahead_reg;
  reg     [PAIRS-1:0] settled;
  reg     [PAIRS-1:0] lossy;
  reg     [PAIRS-1:0] evidence;
  reg     [PAIRS-1:0] waiting;
  reg     [PAIRS-1:0] drain_cand;
  wire    [PAIRS-1:0] step = step_in | fire_hot;
  // Every pair that may step in this cycle. A skip candidate counts whether
  // or not it is picked, so that the answers are judged without the pick
  // chain, which sits behind the filing of the SC.
  wire    [PAIRS-1:0] step_soon = step_in | drain_cand;

  // A pair is settled when the release engine neither holds it pending nor
  // searches for it, so none of its held tags carries the expected number.
  integer             sp;
  always @(*) begin
    for (sp = 0; sp < PAIRS; sp = sp + 1) begin
      settled[sp] = !pend[sp] && !(s1_valid && s1_pair == sp[PAIR_W-1:0]) &&
          !(s2_valid && s2_pair == sp[PAIR_W-1:0]);
      lossy[sp] = (lost_reg[sp] != {NW{1'b0}});
      evidence[sp] = held_any[sp] || ahead_reg[sp];
      waiting[sp] = evidence[sp] && settled[sp];
    end
  end

  // ==========================================================================
  // Head reports
  // ==========================================================================
  // An answer is kept only if its pair has not stepped since the cycle in
  // which its expected number was read for the broadcast.
  reg stale_out_reg;
  reg stale_answer_reg;

  always @(posedge clk) begin
    if (rst) begin
      stale_out_reg    <= 1'b0;
      stale_answer_reg <= 1'b0;
    end else begin
      stale_out_reg    <= step_soon[bc_issue_pair];
      stale_answer_reg <= stale_out_reg || step_soon[bc_out_pair];
    end
  end

  wire answer_fresh = bc_answer_valid && !stale_answer_reg && !step_soon[bc_answer_pair];
  wire answer_class = bc_answer_pair[PAIR_W-1];
  wire [PW-1:0] answer_input = bc_answer_pair[PW-1:0];

  // Buffers whose head was once a copy of the pair ahead of its expected
  // number. The missing copy was written before that head, so it can no
  // longer be in those buffers.
  reg [P-1:0] own_seen_reg[0:PAIRS-1];
  reg [P-1:0] own_seen_next[0:PAIRS-1];
  reg [PAIRS-1:0] ahead_next;
  integer ha;
  integer hr;

  always @(*) begin
    for (ha = 0; ha < PAIRS; ha = ha + 1) begin
      ahead_next[ha]    = ahead_reg[ha];
      own_seen_next[ha] = own_seen_reg[ha];
      if (step[ha]) begin
        ahead_next[ha]    = 1'b0;
        own_seen_next[ha] = {P{1'b0}};
      end else if (bc_answer_valid && bc_answer_pair == ha[PAIR_W-1:0]) begin
        ahead_next[ha] = answer_fresh && (|head_ahead);
        if (answer_fresh) own_seen_next[ha] = own_seen_reg[ha] | head_ahead;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ahead_reg <= {PAIRS{1'b0}};
      for (hr = 0; hr < PAIRS; hr = hr + 1) own_seen_reg[hr] <= {P{1'b0}};
    end else begin
      ahead_reg <= ahead_next;
      for (hr = 0; hr < PAIRS; hr = hr + 1) own_seen_reg[hr] <= own_seen_next[hr];
    end
  end

  // --------------------------------------------------------------------------
  // Heads ahead for pairs without a loss
  // --------------------------------------------------------------------------
  // A head compared in phase 0 of its own delivery SC still shows as
  // ungranted, so the answer of the cycle after a delivery start is not
  // taken for that buffer and class.
  reg          drop_valid_reg;
  reg [PW-1:0] drop_src_reg;
  reg          drop_class_reg;

  always @(posedge clk) begin
    if (rst) begin
      drop_valid_reg <= 1'b0;
      drop_src_reg   <= {PW{1'b0}};
      drop_class_reg <= 1'b0;
    end else begin
      drop_valid_reg <= sc_start && in_valid;
      drop_src_reg   <= in_src;
      drop_class_reg <= in_class;
    end
  end

  reg     [  SETS-1:0] other_valid_reg;
  reg     [    PW-1:0] other_input_reg  [0:SETS-1];
  reg     [  SETS-1:0] other_valid_next;
  reg     [    PW-1:0] other_input_next [0:SETS-1];
  reg     [  SETS-1:0] other_ok;
  reg     [PAIR_W-1:0] other_pair;
  reg                  other_class;
  reg     [    PW-1:0] other_buf;
  integer              fg;
  integer              fr;

  always @(*) begin
    for (fg = 0; fg < SETS; fg = fg + 1) begin
      other_class = (fg >= P);
      other_buf = fg[PW-1:0];
      other_pair = {other_class, other_input_reg[fg]};
      other_valid_next[fg] = other_valid_reg[fg];
      other_input_next[fg] = other_input_reg[fg];
      if (sc_start && in_valid && in_src == other_buf && in_class == other_class) begin
        other_valid_next[fg] = 1'b0;
      end else if (answer_fresh && answer_class == other_class && head_ahead[other_buf] &&
                   !(drop_valid_reg && drop_src_reg == other_buf && drop_class_reg == other_class)) begin
        other_valid_next[fg] = 1'b1;
        other_input_next[fg] = answer_input;
      end else if (step[other_pair] || (answer_fresh && answer_class == other_class &&
                                      answer_input == other_input_reg[fg] && !head_ahead[other_buf])) begin
        other_valid_next[fg] = 1'b0;
      end
      // The head is ahead for a settled pair without a recorded loss
      other_ok[fg] = other_valid_reg[fg] && !lossy[other_pair] && settled[other_pair];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      other_valid_reg <= {SETS{1'b0}};
      for (fr = 0; fr < SETS; fr = fr + 1) other_input_reg[fr] <= {PW{1'b0}};
    end else begin
      other_valid_reg <= other_valid_next;
      for (fr = 0; fr < SETS; fr = fr + 1) other_input_reg[fr] <= other_input_next[fr];
    end
  end

  // ==========================================================================
  // Write order
  // ==========================================================================
  // A class SC is an SC in which a middle buffer takes a copy of the class
  // for this output. The class count steps in phase 1 of every class SC and
  // is the stamp of the copies written in it, so stamps and epoch ages
  // measure class SCs and a stalled output ages none of its copies. The
  // tick leaves in phase 2 and every unit applies it in phase 3, which holds
  // no link or unlink.

  // Copies written into the middle buffers, taken at the start of the SC
  reg [P-1:0] wr_valid_reg;
  reg [P-1:0] wr_class_reg;
  reg         wr_go_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg <= {P{1'b0}};
      wr_class_reg <= {P{1'b0}};
      wr_go_reg    <= 1'b0;
    end else begin
      wr_go_reg <= sc_start;
      if (sc_start) begin
        wr_valid_reg <= mb_cp_valid;
        wr_class_reg <= mb_cp_class;
      end
    end
  end

  // Class counts
  reg     [STAMP_W-1:0] order_count_reg [0:1];
  reg     [STAMP_W-1:0] order_count_next[0:1];
  reg     [        1:0] order_tick_reg;
  reg     [        1:0] age_tick_reg;
  reg     [        1:0] class_write;
  integer               wc;

  always @(*) begin
    for (wc = 0; wc < 2; wc = wc + 1) begin
      class_write[wc] = wr_go_reg && |(wr_valid_reg & (wc[0] ? wr_class_reg : ~wr_class_reg));
      order_count_next[wc] = order_count_reg[wc] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      order_count_reg[0] <= {STAMP_W{1'b0}};
      order_count_reg[1] <= {STAMP_W{1'b0}};
      order_tick_reg     <= 2'b00;
      age_tick_reg       <= 2'b00;
    end else begin
      for (wc = 0; wc < 2; wc = wc + 1) begin
        if (class_write[wc]) order_count_reg[wc] <= order_count_next[wc];
        order_tick_reg[wc] <= class_write[wc] && (order_count_next[wc][EPOCH_W-1:0] == {EPOCH_W{1'b0}});
      end
      age_tick_reg <= order_tick_reg;
    end
  end

  assign order_count = {order_count_reg[1], order_count_reg[0]};
  assign order_tick  = order_tick_reg;

  function automatic [AGE_W-1:0] age_step;
    input [AGE_W-1:0] age;
    input tick;
    begin
      age_step = (tick && age != AGE_OLD) ? age + 1'b1 : age;
    end
  endfunction

  // Copy a was written no later than copy b, for certain. A false result
  // means the order is not known. Ages two or more epochs apart decide
  // alone. Ages at most one epoch apart leave less than three epochs
  // between the writes, so the stamp difference is exact as a signed number.
  function automatic no_later;
    input [STAMP_W-1:0] a_stamp;
    input [AGE_W-1:0] a_age;
    input [STAMP_W-1:0] b_stamp;
    input [AGE_W-1:0] b_age;
    reg [STAMP_W-1:0] diff;
    reg [  AGE_W:0] gap;
    begin
      diff = b_stamp - a_stamp;
      gap  = {1'b0, a_age} - {1'b0, b_age};
      if (b_age == AGE_OLD) no_later = 1'b0;
      else if (!gap[AGE_W] && gap >= AGE_GAP) no_later = 1'b1;
      else if (a_age == AGE_OLD) no_later = 1'b0;
      else if (gap == {(AGE_W + 1) {1'b0}} || gap == AGE_NEAR_POS || gap == AGE_NEAR_NEG)
        no_later = !diff[STAMP_W-1];
      else no_later = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Oldest ahead head of an answer
  // --------------------------------------------------------------------------
  // The search runs over three cycles, so that no cycle holds more than two
  // order compares in series at 16 ports. The answer cycle halves the
  // candidates, the next cycle leaves two, and the third merges them with
  // the evidence copy. A result is dropped if its pair may have stepped in
  // the second cycle, and a step in the third cycle wins over the write.
  reg                   half_valid [0:HALF-1];
  reg     [STAMP_W-1:0] half_stamp [0:HALF-1];
  reg     [  AGE_W-1:0] half_age   [0:HALF-1];
  reg                   half_right;
  integer               hn;

  always @(*) begin
    for (hn = 0; hn < HALF; hn = hn + 1) begin
      half_right = head_ahead[2*hn+1] && (!head_ahead[2*hn] ||
          no_later(head_stamp[(2*hn+1)*STAMP_W+:STAMP_W], head_age[(2*hn+1)*AGE_W+:AGE_W],
                   head_stamp[(2*hn)*STAMP_W+:STAMP_W], head_age[(2*hn)*AGE_W+:AGE_W]));
      half_valid[hn] = head_ahead[2*hn] || head_ahead[2*hn+1];
      half_stamp[hn] = half_right ? head_stamp[(2*hn+1)*STAMP_W+:STAMP_W] :
          head_stamp[(2*hn)*STAMP_W+:STAMP_W];
      half_age[hn] = half_right ? head_age[(2*hn+1)*AGE_W+:AGE_W] : head_age[(2*hn)*AGE_W+:AGE_W];
    end
  end

  reg                   search1_valid_reg;
  reg     [ PAIR_W-1:0] search1_pair_reg;
  reg     [   HALF-1:0] found1_valid_reg;
  reg     [STAMP_W-1:0] found1_stamp_reg  [0:HALF-1];
  reg     [  AGE_W-1:0] found1_age_reg    [0:HALF-1];
  integer               f1;

  always @(posedge clk) begin
    if (rst) begin
      search1_valid_reg <= 1'b0;
      search1_pair_reg  <= {PAIR_W{1'b0}};
      found1_valid_reg  <= {HALF{1'b0}};
    end else begin
      search1_valid_reg <= answer_fresh;
      search1_pair_reg  <= bc_answer_pair;
      for (f1 = 0; f1 < HALF; f1 = f1 + 1) found1_valid_reg[f1] <= half_valid[f1];
    end
  end

  always @(posedge clk) begin
    for (f1 = 0; f1 < HALF; f1 = f1 + 1) begin
      found1_stamp_reg[f1] <= half_stamp[f1];
      found1_age_reg[f1]   <= age_step(half_age[f1], age_tick_reg[answer_class]);
    end
  end

  // Second cycle, a heap over the halves with its leaves from HALF - 1
  reg                   tree_valid [1:2*HALF-2];
  reg     [STAMP_W-1:0] tree_stamp [1:2*HALF-2];
  reg     [  AGE_W-1:0] tree_age   [1:2*HALF-2];
  reg                   tree_right;
  integer               tn;

  always @(*) begin
    for (tn = 0; tn < HALF; tn = tn + 1) begin
      tree_valid[HALF-1+tn] = found1_valid_reg[tn];
      tree_stamp[HALF-1+tn] = found1_stamp_reg[tn];
      tree_age[HALF-1+tn]   = found1_age_reg[tn];
    end
    for (tn = HALF - 2; tn >= 1; tn = tn - 1) begin
      tree_right = tree_valid[2*tn+2] && (!tree_valid[2*tn+1] ||
          no_later(tree_stamp[2*tn+2], tree_age[2*tn+2], tree_stamp[2*tn+1], tree_age[2*tn+1]));
      tree_valid[tn] = tree_valid[2*tn+1] || tree_valid[2*tn+2];
      tree_stamp[tn] = tree_right ? tree_stamp[2*tn+2] : tree_stamp[2*tn+1];
      tree_age[tn] = tree_right ? tree_age[2*tn+2] : tree_age[2*tn+1];
    end
  end

  reg                   search2_valid_reg;
  reg     [ PAIR_W-1:0] search2_pair_reg;
  reg     [        1:0] found2_valid_reg;
  reg     [STAMP_W-1:0] found2_stamp_reg  [1:2];
  reg     [  AGE_W-1:0] found2_age_reg    [1:2];
  integer               f2;

  always @(posedge clk) begin
    if (rst) begin
      search2_valid_reg <= 1'b0;
      search2_pair_reg  <= {PAIR_W{1'b0}};
      found2_valid_reg  <= 2'b00;
    end else begin
      search2_valid_reg <= search1_valid_reg && !step_soon[search1_pair_reg];
      search2_pair_reg  <= search1_pair_reg;
      found2_valid_reg  <= {tree_valid[2], tree_valid[1]};
    end
  end

  always @(posedge clk) begin
    for (f2 = 1; f2 <= 2; f2 = f2 + 1) begin
      found2_stamp_reg[f2] <= tree_stamp[f2];
      found2_age_reg[f2]   <= age_step(tree_age[f2], age_tick_reg[search1_pair_reg[PAIR_W-1]]);
    end
  end

  // --------------------------------------------------------------------------
  // Oldest later copy per pair, and the buffers whose head is no earlier
  // --------------------------------------------------------------------------
  // A head written no earlier than a later copy of the pair keeps every copy
  // behind it younger still, so the bit holds after the head has left. The
  // heads of an answer are compared with the evidence copy held before it,
  // so a new evidence copy sets its flags from the next round on.
  reg     [  PAIRS-1:0] ev_valid_reg;
  reg     [STAMP_W-1:0] ev_stamp_reg     [0:PAIRS-1];
  reg     [  AGE_W-1:0] ev_age_reg       [0:PAIRS-1];
  reg     [      P-1:0] newer_reg        [0:PAIRS-1];
  reg     [      P-1:0] newer_found;
  reg                   pick_right;
  reg                   take_left;
  reg                   take_right;
  reg                   ev_take;
  reg                   ev_new_valid;
  reg     [STAMP_W-1:0] ev_new_stamp;
  reg     [  AGE_W-1:0] ev_new_age;
  integer               nb;
  integer               er;
  integer               es;

  wire                  ev_ask_valid = ev_valid_reg[bc_answer_pair];
  wire    [STAMP_W-1:0] ev_ask_stamp = ev_stamp_reg[bc_answer_pair];
  wire    [  AGE_W-1:0] ev_ask_age = ev_age_reg[bc_answer_pair];
  wire                  ev_old_valid = ev_valid_reg[search2_pair_reg];
  wire    [STAMP_W-1:0] ev_old_stamp = ev_stamp_reg[search2_pair_reg];
  wire    [  AGE_W-1:0] ev_old_age = ev_age_reg[search2_pair_reg];

  always @(*) begin
    for (nb = 0; nb < P; nb = nb + 1) begin
      newer_found[nb] = ev_ask_valid && head_known[nb] &&
          no_later(ev_ask_stamp, ev_ask_age, head_stamp[nb*STAMP_W+:STAMP_W], head_age[nb*AGE_W+:AGE_W]);
    end

    // The two candidates are compared with each other and with the evidence
    // side by side, and the new evidence is the oldest of the three.
    pick_right = found2_valid_reg[1] && (!found2_valid_reg[0] ||
        no_later(found2_stamp_reg[2], found2_age_reg[2], found2_stamp_reg[1], found2_age_reg[1]));
    take_left = found2_valid_reg[0] &&
        (!ev_old_valid || no_later(found2_stamp_reg[1], found2_age_reg[1], ev_old_stamp, ev_old_age));
    take_right = found2_valid_reg[1] &&
        (!ev_old_valid || no_later(found2_stamp_reg[2], found2_age_reg[2], ev_old_stamp, ev_old_age));
    ev_take = pick_right ? take_right : take_left;
    ev_new_valid = ev_old_valid || (|found2_valid_reg);
    ev_new_stamp = !ev_take ? ev_old_stamp : pick_right ? found2_stamp_reg[2] : found2_stamp_reg[1];
    ev_new_age = !ev_take ? ev_old_age : pick_right ? found2_age_reg[2] : found2_age_reg[1];
  end

  always @(posedge clk) begin
    if (rst) begin
      ev_valid_reg <= {PAIRS{1'b0}};
      for (er = 0; er < PAIRS; er = er + 1) newer_reg[er] <= {P{1'b0}};
    end else begin
      for (er = 0; er < PAIRS; er = er + 1) begin
        if (step[er]) begin
          ev_valid_reg[er] <= 1'b0;
          newer_reg[er]    <= {P{1'b0}};
        end else begin
          if (search2_valid_reg && search2_pair_reg == er[PAIR_W-1:0]) ev_valid_reg[er] <= ev_new_valid;
          if (answer_fresh && bc_answer_pair == er[PAIR_W-1:0]) newer_reg[er] <= newer_reg[er] | newer_found;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (es = 0; es < PAIRS; es = es + 1) begin
      if (search2_valid_reg && search2_pair_reg == es[PAIR_W-1:0]) begin
        ev_stamp_reg[es] <= ev_new_stamp;
        ev_age_reg[es]   <= age_step(ev_new_age, age_tick_reg[(es>=P)?1 : 0]);
      end else begin
        ev_age_reg[es] <= age_step(ev_age_reg[es], age_tick_reg[(es>=P)?1 : 0]);
      end
    end
  end

  // ==========================================================================
  // Middle-buffer occupancy and drains
  // ==========================================================================
  // A copy counts from the SC in which it is written into its middle buffer
  // until it is filed here. Writes are taken in phase 1 and filings in
  // phase 5, so a count never moves both ways in one cycle.
  reg [NW-1:0] occ_reg[0:SETS-1];
  reg [NW-1:0] occ_next[0:SETS-1];
  reg [NW-1:0] snap_reg[0:SETS-1];
  reg [SETS-1:0] occ_inc;
  reg [SETS-1:0] occ_dec;
  reg [SETS-1:0] snap_zero;
  reg [PAIRS-1:0] cover_reg;
  reg [PAIRS-1:0] done_reg;
  reg [PAIRS-1:0] need;
  reg [PAIRS-1:0] done_set;
  reg [1:0] drain_start;
  reg [P-1:0] clear_buf;
  reg occ_class;
  reg [PW-1:0] occ_buf;
  integer oc;
  integer op;
  integer ob;
  integer orr;

  always @(*) begin
    for (oc = 0; oc < SETS; oc = oc + 1) begin
      occ_class = (oc >= P);
      occ_buf = oc[PW-1:0];
      occ_inc[oc] = wr_go_reg && wr_valid_reg[occ_buf] && wr_class_reg[occ_buf] == occ_class;
      occ_dec[oc] = file && in_src == occ_buf && in_class == occ_class;
      occ_next[oc] = occ_reg[oc] + {{(NW - 1) {1'b0}}, occ_inc[oc]} - {{(NW - 1) {1'b0}}, occ_dec[oc]};
      snap_zero[oc] = (snap_reg[oc] == {NW{1'b0}});
    end

    // A drain of a class starts when a pair with a recorded loss holds or
    // sees a later copy of its own and is neither drained nor covered. The
    // new snapshot also covers the pairs of the drain before, whose missing
    // copies were written earlier still.
    for (op = 0; op < PAIRS; op = op + 1) need[op] = lossy[op] && evidence[op] && !done_reg[op];
    drain_start = {|(need[PAIRS-1:P] & ~cover_reg[PAIRS-1:P]), |(need[P-1:0] & ~cover_reg[P-1:0])};

    // A buffer is clear for a pair when its copies of the snapshot have all
    // been filed, when its head was a later copy of the pair, when its head
    // is ahead for a settled pair without a recorded loss, or when its head
    // was written no earlier than the pair's oldest later copy at a head.
    for (op = 0; op < PAIRS; op = op + 1) begin
      for (ob = 0; ob < P; ob = ob + 1) begin
        clear_buf[ob] = snap_zero[(op >= P) ? ob + P : ob] || own_seen_reg[op][ob] ||
            other_ok[(op >= P) ? ob + P : ob] || newer_reg[op][ob];
      end
      done_set[op] = cover_reg[op] && (&clear_buf);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (orr = 0; orr < SETS; orr = orr + 1) begin
        occ_reg[orr]  <= {NW{1'b0}};
        snap_reg[orr] <= {NW{1'b0}};
      end
      cover_reg <= {PAIRS{1'b0}};
      done_reg  <= {PAIRS{1'b0}};
    end else begin
      for (orr = 0; orr < SETS; orr = orr + 1) begin
        occ_reg[orr] <= occ_next[orr];
        if (drain_start[(orr>=P)?1 : 0]) snap_reg[orr] <= occ_next[orr];
        else if (occ_dec[orr] && !snap_zero[orr]) snap_reg[orr] <= snap_reg[orr] - 1'b1;
      end
      for (orr = 0; orr < PAIRS; orr = orr + 1) begin
        if (step[orr] || done_set[orr]) cover_reg[orr] <= 1'b0;
        else if (drain_start[(orr>=P)?1 : 0]) cover_reg[orr] <= need[orr] || cover_reg[orr];
        if (step[orr]) done_reg[orr] <= 1'b0;
        else if (done_set[orr]) done_reg[orr] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Loss timers
  // ==========================================================================
  reg [TIMER_W-1:0] timer_limit_reg;
  reg [TIMER_W-1:0] timer_reg[0:PAIRS-1];
  reg [PAIRS-1:0] expire_reg;
  integer tm;

  always @(posedge clk) begin
    if (rst) timer_limit_reg <= {TIMER_W{1'b1}};
    else if (cfg_loss_timeout < TIMEOUT_MIN) timer_limit_reg <= TIMEOUT_MIN - 1'b1;
    else timer_limit_reg <= cfg_loss_timeout - 1'b1;
  end

  // The timer of a pair runs while it has a recorded loss and holds or sees
  // a later copy, and restarts only when its own expected number steps.
  always @(posedge clk) begin
    if (rst) begin
      for (tm = 0; tm < PAIRS; tm = tm + 1) timer_reg[tm] <= {TIMER_W{1'b0}};
      expire_reg <= {PAIRS{1'b0}};
    end else begin
      for (tm = 0; tm < PAIRS; tm = tm + 1) begin
        if (step[tm]) begin
          timer_reg[tm]  <= {TIMER_W{1'b0}};
          expire_reg[tm] <= 1'b0;
        end else if (lossy[tm] && evidence[tm]) begin
          if (timer_reg[tm] != timer_limit_reg) timer_reg[tm] <= timer_reg[tm] + 1'b1;
          expire_reg[tm] <= (timer_reg[tm] >= timer_limit_reg);
        end
      end
    end
  end

  // ==========================================================================
  // Skips
  // ==========================================================================
  reg [PAIRS-1:0] fire_cand;
  reg [PAIRS-1:0] fire_below;
  reg [PAIRS-1:0] fire_hot_w;
  integer fp;
  integer lp;

  always @(*) begin
    for (fp = 0; fp < PAIRS; fp = fp + 1) begin
      drain_cand[fp] = expire_reg[fp] && waiting[fp] && lossy[fp] && done_reg[fp];
    end
    // No skip while an arrival is sorted and filed. One skip per cycle, the
    // lowest pair first.
    fire_cand  = drain_cand & {PAIRS{!skip_hold}};
    fire_below = fire_cand << 1;
    for (fp = 1; fp < PAIRS; fp = fp * 2) fire_below = fire_below | (fire_below << fp);
    fire_hot_w = fire_cand & ~fire_below;
  end

  assign fire_hot = fire_hot_w;
  assign fire_any = |fire_cand;

  // Lost-copy counts per pair, an anonymous token still names its input
  always @(posedge clk) begin
    if (rst) begin
      for (lp = 0; lp < PAIRS; lp = lp + 1) lost_reg[lp] <= {NW{1'b0}};
    end else begin
      for (lp = 0; lp < PAIRS; lp = lp + 1) begin
        lost_reg[lp] <= lost_reg[lp] + {{(NW - 1) {1'b0}}, lost_add && lost_pair == lp[PAIR_W-1:0]} -
            {{(NW - 1) {1'b0}}, fire_hot_w[lp]};
      end
    end
  end

endmodule
