// ============================================================================
// jx_copy_sel_seg.v : one capacity segment, two pipeline stages
// ============================================================================

module jx_copy_sel_seg #(
    parameter integer NUM_PORTS = 16,
    parameter integer FCN_W     = 5,
    parameter integer MAX_CAP   = 16,
    parameter integer CAP_W     = 5
) (
    input wire clk,
    input wire rst,
    input wire load,
    input wire skip,

    // Stage A inputs, sampled when load is set
    input wire [              CAP_W-1:0] cap,
    input wire [          NUM_PORTS-1:0] open_in,
    input wire [NUM_PORTS*NUM_PORTS-1:0] offer_any,
    input wire [NUM_PORTS*NUM_PORTS-1:0] offer_high,
    input wire [NUM_PORTS*NUM_PORTS-1:0] rot_high,
    input wire [NUM_PORTS*NUM_PORTS-1:0] rot_low,

    // Stage B results, valid in the cycle after load
    output reg [      NUM_PORTS-1:0] sel,
    output reg [      NUM_PORTS-1:0] sel_low,
    output reg [NUM_PORTS*FCN_W-1:0] sel_fcn,
    output reg [NUM_PORTS*CAP_W-1:0] sel_before,
    output reg [          CAP_W-1:0] used,
    output reg [          CAP_W-1:0] cap_left
);

  localparam integer NP = NUM_PORTS;
  localparam integer LV = MAX_CAP;
  localparam integer LW = $clog2(MAX_CAP + 1);
  localparam integer SUM_W = $clog2(NUM_PORTS * MAX_CAP + 1);

  integer                 i;
  integer                 j;
  integer                 f;

  // ==========================================================================
  // Stage A
  // ==========================================================================
  // Item of each open input. offer_any and offer_high are indexed
  // input*NUM_PORTS + fcn - 1, rot_high and rot_low (fcn - 1)*NUM_PORTS +
  // input. Only levels up to MAX_CAP are looked at because the capacity never
  // exceeds it.
  reg     [    NP*LV-1:0] fit;
  reg     [NP*(LV+1)-1:0] at_or_above;
  reg     [    NP*LV-1:0] level;
  reg     [       NP-1:0] item;
  reg     [       NP-1:0] item_low;
  reg     [       NP-1:0] item_rot;
  reg     [    NP*LW-1:0] item_fcn;
  reg     [    NP*LW-1:0] room;

  always @* begin
    fit         = {(NP * LV) {1'b0}};
    at_or_above = {(NP * (LV + 1)) {1'b0}};
    level       = {(NP * LV) {1'b0}};
    item        = {NP{1'b0}};
    item_low    = {NP{1'b0}};
    item_rot    = {NP{1'b0}};
    item_fcn    = {(NP * LW) {1'b0}};
    room        = {(NP * LW) {1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      for (f = LV; f >= 1; f = f - 1) begin
        fit[i*LV+f-1] = offer_any[i*NP+f-1] & open_in[i] & (f <= cap);
        at_or_above[i*(LV+1)+f-1] = at_or_above[i*(LV+1)+f] | fit[i*LV+f-1];
        level[i*LV+f-1] = fit[i*LV+f-1] & ~at_or_above[i*(LV+1)+f];
        if (level[i*LV+f-1]) begin
          item_fcn[i*LW+:LW] = f[LW-1:0];
          item_low[i] = ~offer_high[i*NP+f-1];
          if (offer_high[i*NP+f-1]) item_rot[i] = rot_high[(f-1)*NP+i];
          else item_rot[i] = rot_low[(f-1)*NP+i];
        end
      end
      item[i] = at_or_above[i*(LV+1)];
      // Room for the items ahead of this one, never negative for an item
      room[i*LW+:LW] = cap[LW-1:0] - item_fcn[i*LW+:LW];
    end
  end

  // Item j comes before item i when its FCN is larger, or at the same FCN when
  // it is high class against low, or of the same class and earlier in the
  // rotation of that level and class. Items of one FCN share the level, so
  // the rotation bit each item took at its own level decides between them.
  reg [NP*NP-1:0] ahead;
  reg             same_fcn;
  reg             more_fcn;
  reg             first_turn;

  always @* begin
    ahead      = {(NP * NP) {1'b0}};
    same_fcn   = 1'b0;
    more_fcn   = 1'b0;
    first_turn = 1'b0;
    for (i = 0; i < NP; i = i + 1) begin
      for (j = 0; j < NP; j = j + 1) begin
        if (j != i) begin
          same_fcn = item_fcn[j*LW+:LW] == item_fcn[i*LW+:LW];
          more_fcn = item_fcn[j*LW+:LW] > item_fcn[i*LW+:LW];
          if (item_rot[j] == item_rot[i]) first_turn = j < i;
          else first_turn = item_rot[j];
          ahead[j*NP+i] = item[j] & item[i] & (more_fcn | (same_fcn &
              ((~item_low[j] & item_low[i]) | ((item_low[j] == item_low[i]) & first_turn))));
        end
      end
    end
  end

  // ==========================================================================
  // Stage register
  // ==========================================================================
  // With skip set the register takes no items, so stage B selects nothing.
  reg [   NP-1:0] item_reg;
  reg [   NP-1:0] item_low_reg;
  reg [NP*LW-1:0] item_fcn_reg;
  reg [NP*LW-1:0] room_reg;
  reg [NP*NP-1:0] ahead_reg;

  always @(posedge clk) begin
    if (rst) begin
      item_reg     <= {NP{1'b0}};
      item_low_reg <= {NP{1'b0}};
      item_fcn_reg <= {(NP * LW) {1'b0}};
      room_reg     <= {(NP * LW) {1'b0}};
      ahead_reg    <= {(NP * NP) {1'b0}};
    end else if (load) begin
      item_reg     <= item & {NP{~skip}};
      item_low_reg <= item_low;
      item_fcn_reg <= item_fcn;
      room_reg     <= room;
      ahead_reg    <= ahead;
    end
  end

  // ==========================================================================
  // Stage B
  // ==========================================================================
  // Demand of the items ahead of each item
  reg     [2*NP*SUM_W-1:0] tree;
  reg     [  NP*SUM_W-1:0] demand;
  integer                  n;

  always @* begin
    tree   = {(2 * NP * SUM_W) {1'b0}};
    demand = {(NP * SUM_W) {1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      for (j = 0; j < NP; j = j + 1) begin
        tree[(NP+j)*SUM_W+:SUM_W] = {SUM_W{1'b0}};
        if (ahead_reg[j*NP+i]) tree[(NP+j)*SUM_W+:LW] = item_fcn_reg[j*LW+:LW];
      end
      for (n = NP - 1; n >= 1; n = n - 1) begin
        tree[n*SUM_W+:SUM_W] = tree[(2*n)*SUM_W+:SUM_W] + tree[(2*n+1)*SUM_W+:SUM_W];
      end
      demand[i*SUM_W+:SUM_W] = tree[SUM_W+:SUM_W];
    end
  end

  // Selection, the prefix that fits. The capacity after each item is formed
  // beside the compare, so that only a one-hot pick of the last selected item
  // remains after it.
  reg [   NP-1:0] miss_at;
  reg [NP*LW-1:0] left_after;
  reg [NP*LW-1:0] through;
  reg [SUM_W-1:0] room_wide;

  always @* begin
    sel        = {NP{1'b0}};
    sel_low    = {NP{1'b0}};
    sel_fcn    = {(NP * FCN_W) {1'b0}};
    sel_before = {(NP * CAP_W) {1'b0}};
    miss_at    = {NP{1'b0}};
    left_after = {(NP * LW) {1'b0}};
    through    = {(NP * LW) {1'b0}};
    room_wide  = {SUM_W{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      room_wide[LW-1:0] = room_reg[i*LW+:LW];
      sel[i] = item_reg[i] & (demand[i*SUM_W+:SUM_W] <= room_wide);
      miss_at[i] = item_reg[i] & ~sel[i];
      left_after[i*LW+:LW] = room_reg[i*LW+:LW] - demand[i*SUM_W+:LW];
      through[i*LW+:LW] = demand[i*SUM_W+:LW] + item_fcn_reg[i*LW+:LW];
      if (sel[i]) begin
        sel_low[i] = item_low_reg[i];
        sel_fcn[i*FCN_W+:LW] = item_fcn_reg[i*LW+:LW];
        sel_before[i*CAP_W+:LW] = demand[i*SUM_W+:LW];
      end
    end
  end

  reg [NP-1:0] last;

  always @* begin
    last     = {NP{1'b0}};
    used     = {CAP_W{1'b0}};
    cap_left = {CAP_W{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      last[i] = sel[i];
      for (j = 0; j < NP; j = j + 1) begin
        if (j != i && sel[j] && ahead_reg[i*NP+j]) last[i] = 1'b0;
      end
      if (last[i]) begin
        used[LW-1:0]     = used[LW-1:0] | through[i*LW+:LW];
        cap_left[LW-1:0] = cap_left[LW-1:0] | left_after[i*LW+:LW];
      end
    end
    // Without a miss nothing open fits any more, so the next segment is empty
    if (!(|miss_at)) cap_left = {CAP_W{1'b0}};
  end

endmodule
