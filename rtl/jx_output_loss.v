// ============================================================================
// jx_output_loss.v : loss timers and middle-buffer drains of an output
// ============================================================================

`include "jx_defs.vh"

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
    input wire [     `JX_PORT_W:0] bc_issue_pair,
    input wire [     `JX_PORT_W:0] bc_out_pair,
    input wire                     bc_answer_valid,
    input wire [     `JX_PORT_W:0] bc_answer_pair,
    input wire [`JX_NUM_PORTS-1:0] head_ahead,
    input wire [              1:0] head_ok,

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
  wire    [PAIRS-1:0] step = step_in | fire_hot;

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
      stale_out_reg    <= step[bc_issue_pair];
      stale_answer_reg <= stale_out_reg || step[bc_out_pair];
    end
  end

  wire answer_fresh = bc_answer_valid && !stale_answer_reg && !step[bc_answer_pair];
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
  // Middle-buffer occupancy and drains
  // ==========================================================================
  // A copy counts from the SC in which it is written into its middle buffer
  // until it is filed here. Writes are taken in phase 1 and filings in
  // phase 5, so a count never moves both ways in one cycle.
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
    // been filed, when its head was a later copy of the pair, or when its
    // head is ahead for a settled pair without a recorded loss.
    for (op = 0; op < PAIRS; op = op + 1) begin
      for (ob = 0; ob < P; ob = ob + 1) begin
        clear_buf[ob] = snap_zero[(op >= P) ? ob + P : ob] || own_seen_reg[op][ob] ||
            other_ok[(op >= P) ? ob + P : ob];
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

  // --------------------------------------------------------------------------
  // Quiet class with more than one recorded loss
  // --------------------------------------------------------------------------
  // Two pairs with a recorded loss can each block the other's drain with an
  // ahead copy at a buffer head. The quiet rule then skips the lowest such
  // pair once the class has been still for the timeout and no pair of it
  // has drained, and it can step over a copy that is still queued.
  // The match of the next SC shows on in_valid in the idle cycles of a
  // stretch, so the arrival of this SC is kept from its sc_start
  reg  arrive_valid_reg;
  reg  arrive_class_reg;
  wire arrive_valid = sc_start ? in_valid : arrive_valid_reg;
  wire arrive_class = sc_start ? in_class : arrive_class_reg;

  always @(posedge clk) begin
    if (rst) begin
      arrive_valid_reg <= 1'b0;
      arrive_class_reg <= 1'b0;
    end else if (sc_start) begin
      arrive_valid_reg <= in_valid;
      arrive_class_reg <= in_class;
    end
  end

  reg [TIMER_W-1:0] quiet_reg[0:1];
  reg [PAIRS-1:0] quiet_wait_reg;
  reg [1:0] quiet_now;
  reg [1:0] quiet_full;
  reg [1:0] multi;
  reg [1:0] class_done;
  reg [P-1:0] class_lossy;
  reg [P-1:0] class_settled;
  integer ci;
  integer cr;
  integer qp;

  always @(*) begin
    for (ci = 0; ci < 2; ci = ci + 1) begin
      class_lossy = lossy[ci*P+:P];
      class_settled = settled[ci*P+:P];
      quiet_now[ci] = !(arrive_valid && arrive_class == ci[0]) && !head_ok[ci] && (&class_settled);
      quiet_full[ci] = quiet_now[ci] && (quiet_reg[ci] == timer_limit_reg);
      multi[ci] = ((class_lossy & (class_lossy - 1'b1)) != {P{1'b0}});
      class_done[ci] = |done_reg[ci*P+:P];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      quiet_reg[0]   <= {TIMER_W{1'b0}};
      quiet_reg[1]   <= {TIMER_W{1'b0}};
      quiet_wait_reg <= {PAIRS{1'b0}};
    end else begin
      for (cr = 0; cr < 2; cr = cr + 1) begin
        if (!quiet_now[cr]) quiet_reg[cr] <= {TIMER_W{1'b0}};
        else if (quiet_reg[cr] != timer_limit_reg) quiet_reg[cr] <= quiet_reg[cr] + 1'b1;
      end
      for (qp = 0; qp < PAIRS; qp = qp + 1) begin
        quiet_wait_reg[qp] <= quiet_now[(qp >= P) ? 1 : 0] && waiting[qp] &&
            (quiet_reg[(qp >= P) ? 1 : 0] == {TIMER_W{1'b0}} || quiet_wait_reg[qp]);
      end
    end
  end

  // ==========================================================================
  // Skips
  // ==========================================================================
  reg [PAIRS-1:0] drain_cand;
  reg [PAIRS-1:0] quiet_cand;
  reg [PAIRS-1:0] fire_cand;
  reg [PAIRS-1:0] fire_below;
  reg [PAIRS-1:0] fire_hot_w;
  integer fp;
  integer lp;

  always @(*) begin
    for (fp = 0; fp < PAIRS; fp = fp + 1) begin
      drain_cand[fp] = expire_reg[fp] && waiting[fp] && lossy[fp] && done_reg[fp];
      quiet_cand[fp] = expire_reg[fp] && waiting[fp] && lossy[fp] && quiet_wait_reg[fp] &&
          quiet_full[(fp >= P) ? 1 : 0] && multi[(fp >= P) ? 1 : 0] && !class_done[(fp >= P) ? 1 : 0];
    end
    // No skip while an arrival is sorted and filed. One skip per cycle, a
    // drained pair first, then the lowest pair.
    fire_cand  = ((drain_cand != {PAIRS{1'b0}}) ? drain_cand : quiet_cand) & {PAIRS{!skip_hold}};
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
