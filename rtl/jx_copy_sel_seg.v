// ============================================================================
// jx_copy_sel_seg.v : one capacity segment of the largest-FCN-first walk
// ============================================================================

module jx_copy_sel_seg #(
    parameter integer NUM_PORTS = 16,
    parameter integer FCN_W     = 5,
    parameter integer MAX_CAP   = 16,
    parameter integer CAP_W     = 5
) (
    input wire [              CAP_W-1:0] cap,
    input wire [          NUM_PORTS-1:0] open_in,
    input wire [NUM_PORTS*NUM_PORTS-1:0] offer_any,
    input wire [NUM_PORTS*NUM_PORTS-1:0] offer_high,
    input wire [NUM_PORTS*NUM_PORTS-1:0] rot_high,
    input wire [NUM_PORTS*NUM_PORTS-1:0] rot_low,

    output reg [      NUM_PORTS-1:0] sel,
    output reg [      NUM_PORTS-1:0] sel_low,
    output reg [NUM_PORTS*FCN_W-1:0] sel_fcn,
    output reg [NUM_PORTS*CAP_W-1:0] sel_before,
    output reg [          CAP_W-1:0] used,
    output reg [          CAP_W-1:0] cap_left
);

  localparam integer NP = NUM_PORTS;
  localparam integer LV = MAX_CAP;
  localparam integer SUM_W = $clog2(NUM_PORTS * MAX_CAP + 1);

  // --------------------------------------------------------------------------
  // Item of each open input
  // --------------------------------------------------------------------------
  // offer_any and offer_high are indexed input*NUM_PORTS + fcn - 1, rot_high
  // and rot_low (fcn - 1)*NUM_PORTS + input. Only levels up to MAX_CAP are
  // looked at because the capacity never exceeds it.
  reg     [    NP*LV-1:0] fit;
  reg     [NP*(LV+1)-1:0] at_or_above;
  reg     [    NP*LV-1:0] level;
  reg     [       NP-1:0] item;
  reg     [       NP-1:0] item_low;
  reg     [       NP-1:0] item_rot;
  reg     [ NP*SUM_W-1:0] item_fcn;

  integer                 i;
  integer                 j;
  integer                 f;

  always @* begin
    fit         = {(NP * LV) {1'b0}};
    at_or_above = {(NP * (LV + 1)) {1'b0}};
    level       = {(NP * LV) {1'b0}};
    item        = {NP{1'b0}};
    item_low    = {NP{1'b0}};
    item_rot    = {NP{1'b0}};
    item_fcn    = {(NP * SUM_W) {1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      for (f = LV; f >= 1; f = f - 1) begin
        fit[i*LV+f-1] = offer_any[i*NP+f-1] & open_in[i] & (f <= cap);
        at_or_above[i*(LV+1)+f-1] = at_or_above[i*(LV+1)+f] | fit[i*LV+f-1];
        level[i*LV+f-1] = fit[i*LV+f-1] & ~at_or_above[i*(LV+1)+f];
        if (level[i*LV+f-1]) begin
          item_fcn[i*SUM_W+:SUM_W] = f[SUM_W-1:0];
          item_low[i] = ~offer_high[i*NP+f-1];
          if (offer_high[i*NP+f-1]) item_rot[i] = rot_high[(f-1)*NP+i];
          else item_rot[i] = rot_low[(f-1)*NP+i];
        end
      end
      item[i] = at_or_above[i*(LV+1)];
    end
  end

  // --------------------------------------------------------------------------
  // Order between items
  // --------------------------------------------------------------------------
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
          same_fcn = item_fcn[j*SUM_W+:SUM_W] == item_fcn[i*SUM_W+:SUM_W];
          more_fcn = item_fcn[j*SUM_W+:SUM_W] > item_fcn[i*SUM_W+:SUM_W];
          if (item_rot[j] == item_rot[i]) first_turn = j < i;
          else first_turn = item_rot[j];
          ahead[j*NP+i] = item[j] & item[i] & (more_fcn | (same_fcn &
              ((~item_low[j] & item_low[i]) | ((item_low[j] == item_low[i]) & first_turn))));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Running demand up to and including each item
  // --------------------------------------------------------------------------
  reg     [2*NP*SUM_W-1:0] tree;
  reg     [  NP*SUM_W-1:0] through;
  integer                  n;

  always @* begin
    tree    = {(2 * NP * SUM_W) {1'b0}};
    through = {(NP * SUM_W) {1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      for (j = 0; j < NP; j = j + 1) begin
        if (j == i || ahead[j*NP+i]) tree[(NP+j)*SUM_W+:SUM_W] = item_fcn[j*SUM_W+:SUM_W];
        else tree[(NP+j)*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      end
      for (n = NP - 1; n >= 1; n = n - 1) begin
        tree[n*SUM_W+:SUM_W] = tree[(2*n)*SUM_W+:SUM_W] + tree[(2*n+1)*SUM_W+:SUM_W];
      end
      through[i*SUM_W+:SUM_W] = tree[SUM_W+:SUM_W];
    end
  end

  // --------------------------------------------------------------------------
  // Selection, prefix that fits
  // --------------------------------------------------------------------------
  reg [NP-1:0] last;
  reg          miss;

  always @* begin
    sel        = {NP{1'b0}};
    sel_low    = {NP{1'b0}};
    sel_fcn    = {(NP * FCN_W) {1'b0}};
    sel_before = {(NP * CAP_W) {1'b0}};
    miss       = 1'b0;
    for (i = 0; i < NP; i = i + 1) begin
      sel[i] = item[i] & (through[i*SUM_W+:SUM_W] <= {{(SUM_W - CAP_W) {1'b0}}, cap});
      miss   = miss | (item[i] & ~sel[i]);
      if (sel[i]) begin
        sel_low[i] = item_low[i];
        sel_fcn[i*FCN_W+:FCN_W] = item_fcn[i*SUM_W+:FCN_W];
        sel_before[i*CAP_W+:CAP_W] = through[i*SUM_W+:CAP_W] - item_fcn[i*SUM_W+:CAP_W];
      end
    end
  end

  // The capacity after each item is formed beside the compare, so that only a
  // one-hot pick of the last selected item remains after it.
  reg [NP*CAP_W-1:0] left_after;

  always @* begin
    last       = {NP{1'b0}};
    used       = {CAP_W{1'b0}};
    cap_left   = {CAP_W{1'b0}};
    left_after = {(NP * CAP_W) {1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      left_after[i*CAP_W+:CAP_W] = cap - through[i*SUM_W+:CAP_W];
      last[i] = sel[i];
      for (j = 0; j < NP; j = j + 1) begin
        if (j != i && sel[j] && ahead[i*NP+j]) last[i] = 1'b0;
      end
      if (last[i]) begin
        used     = through[i*SUM_W+:CAP_W];
        cap_left = left_after[i*CAP_W+:CAP_W];
      end
    end
    // Without a miss nothing open fits any more, so the next segment is empty
    if (!miss) cap_left = {CAP_W{1'b0}};
  end

endmodule
