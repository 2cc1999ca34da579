// ============================================================================
// jx_copy_sel_tail.v : level walk of a capacity of three or less
// ============================================================================

module jx_copy_sel_tail #(
    parameter integer NUM_PORTS = 16,
    parameter integer FCN_W     = 5,
    parameter integer MAX_CAP   = 3,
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
    output reg [          CAP_W-1:0] used
);

  localparam integer NP = NUM_PORTS;
  localparam integer LV = 3;
  localparam integer POS_W = 2;
  localparam [CAP_W-1:0] CAP_TWO = 2;
  localparam [CAP_W-1:0] CAP_THREE = 3;
  localparam [FCN_W-1:0] FCN_ONE = 1;
  localparam [FCN_W-1:0] FCN_TWO = 2;
  localparam [FCN_W-1:0] FCN_THREE = 3;

  integer i;
  integer j;
  integer f;

  // ==========================================================================
  // Candidates and visiting order per level
  // ==========================================================================
  // Every open input with a nonempty queue at a level is a candidate there,
  // whether or not it has a larger one. Levels above MAX_CAP stay empty.
  reg [   NP*LV-1:0] cand;
  reg [   NP*LV-1:0] cand_low;
  reg [   NP*LV-1:0] cand_rot;
  reg [NP*LV*POS_W-1:0] pos;

  always @* begin
    cand     = {(NP * LV) {1'b0}};
    cand_low = {(NP * LV) {1'b0}};
    cand_rot = {(NP * LV) {1'b0}};
    for (f = 1; f <= LV; f = f + 1) begin
      for (i = 0; i < NP; i = i + 1) begin
        if (f <= MAX_CAP) begin
          cand[(f-1)*NP+i] = open_in[i] & offer_any[i*NP+f-1];
          cand_low[(f-1)*NP+i] = ~offer_high[i*NP+f-1];
          if (offer_high[i*NP+f-1]) cand_rot[(f-1)*NP+i] = rot_high[(f-1)*NP+i];
          else cand_rot[(f-1)*NP+i] = rot_low[(f-1)*NP+i];
        end
      end
    end
  end

  // Count of set bits up to three, as a tree
  function [1:0] count_to_three;
    input [NP-1:0] bits;
    reg [2*NP*3-1:0] node;
    integer n;
    begin
      node = {(2 * NP * 3) {1'b0}};
      for (n = 0; n < NP; n = n + 1) node[(NP+n)*3] = bits[n];
      for (n = NP - 1; n >= 1; n = n - 1) begin
        node[n*3+:3] = node[(2*n)*3+:3] + node[(2*n+1)*3+:3];
        if (node[n*3+2]) node[n*3+:3] = 3'd3;
      end
      count_to_three = node[3+:2];
    end
  endfunction

  // Number of candidates visited before each one at its level
  reg [NP-1:0] ahead;
  reg          earlier;
  reg [   1:0] ones;

  always @* begin
    pos     = {(NP * LV * POS_W) {1'b0}};
    ahead   = {NP{1'b0}};
    earlier = 1'b0;
    ones    = 2'd0;
    for (f = 0; f < LV; f = f + 1) begin
      for (i = 0; i < NP; i = i + 1) begin
        ahead = {NP{1'b0}};
        for (j = 0; j < NP; j = j + 1) begin
          if (j != i) begin
            if (cand_low[f*NP+j] != cand_low[f*NP+i]) earlier = ~cand_low[f*NP+j];
            else if (cand_rot[f*NP+j] != cand_rot[f*NP+i]) earlier = cand_rot[f*NP+j];
            else earlier = j < i;
            ahead[j] = cand[f*NP+j] & earlier;
          end
        end
        pos[(f*NP+i)*POS_W+:POS_W] = count_to_three(ahead);
      end
    end
    // Level 1 candidates, counted up to three
    ones = count_to_three(cand[NP-1:0]);
  end

  // ==========================================================================
  // Walk
  // ==========================================================================
  // A capacity of three takes the first level 3 candidate and ends. Otherwise
  // a capacity of two or more takes the first level 2 candidate, and level 1
  // fills what is left, passing over the input taken at level 2.
  reg [   NP-1:0] first_three;
  reg [   NP-1:0] first_two;
  reg [   NP-1:0] first_one;
  reg             take_three;
  reg             take_two;
  reg [      1:0] left;
  reg             second_one;
  reg [      1:0] ones_free;
  reg [      1:0] ones_taken;
  reg [POS_W-1:0] pos_one;

  always @* begin
    for (i = 0; i < NP; i = i + 1) begin
      first_three[i] = cand[2*NP+i] & (pos[(2*NP+i)*POS_W+:POS_W] == {POS_W{1'b0}});
      first_two[i]   = cand[NP+i] & (pos[(NP+i)*POS_W+:POS_W] == {POS_W{1'b0}});
      first_one[i]   = cand[i] & (pos[i*POS_W+:POS_W] == {POS_W{1'b0}});
    end
    take_three = (cap == CAP_THREE) & (|cand[2*NP+:NP]);
    take_two   = ~take_three & (cap >= CAP_TWO) & (|cand[NP+:NP]);
    if (take_three) left = 2'd0;
    else if (take_two) left = cap[1:0] - 2'd2;
    else left = cap[1:0];
    // The level 2 input is the first level 1 candidate, so the second is taken
    second_one = take_two & (|(first_one & first_two));

    ones_free  = ones;
    if (take_two && (|(cand[NP-1:0] & first_two))) ones_free = ones - 1'b1;
    if (ones_free < left) ones_taken = ones_free;
    else ones_taken = left;

    sel        = {NP{1'b0}};
    sel_low    = {NP{1'b0}};
    sel_fcn    = {(NP * FCN_W) {1'b0}};
    sel_before = {(NP * CAP_W) {1'b0}};
    pos_one    = {POS_W{1'b0}};
    for (i = 0; i < NP; i = i + 1) begin
      pos_one = pos[i*POS_W+:POS_W];
      if (take_three) begin
        if (first_three[i]) begin
          sel[i] = 1'b1;
          sel_low[i] = cand_low[2*NP+i];
          sel_fcn[i*FCN_W+:FCN_W] = FCN_THREE;
        end
      end else begin
        if (take_two && first_two[i]) begin
          sel[i] = 1'b1;
          sel_low[i] = cand_low[NP+i];
          sel_fcn[i*FCN_W+:FCN_W] = FCN_TWO;
        end else if (cand[i] && !(take_two && first_two[i])) begin
          if (take_two) begin
            // At most one slot is left after level 2
            if (left != 2'd0 && (pos_one == 2'd0 || (second_one && pos_one == 2'd1))) begin
              sel[i] = 1'b1;
              sel_before[i*CAP_W+:CAP_W] = CAP_TWO;
            end
          end else if (pos_one < left) begin
            sel[i] = 1'b1;
            sel_before[i*CAP_W+:POS_W] = pos_one;
          end
          if (sel[i]) begin
            sel_low[i] = cand_low[i];
            sel_fcn[i*FCN_W+:FCN_W] = FCN_ONE;
          end
        end
      end
    end

    used = {CAP_W{1'b0}};
    if (take_three) used = CAP_THREE;
    else if (take_two) used[1:0] = ones_taken + 2'd2;
    else used[1:0] = ones_taken;
  end

endmodule
