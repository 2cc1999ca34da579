// ============================================================================
// jx_copy_sel_tail_fv.sv : copy selector tail against the level walk
// ============================================================================

`include "jx_defs.vh"

module jx_copy_sel_tail_fv (
    input wire                                   clk,
    input wire [                  `JX_FCN_W-1:0] cap,
    input wire [              `JX_NUM_PORTS-1:0] open_in,
    input wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0] offer_high,
    input wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0] offer_low,
    input wire [             2*3*`JX_PORT_W-1:0] ptr
);

  localparam integer NP = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer FW = `JX_FCN_W;
  localparam integer LV = 3;

  // --------------------------------------------------------------------------
  // Tail under test
  // --------------------------------------------------------------------------
  reg [NP*NP-1:0] offer_any;
  reg [NP*NP-1:0] rot_high;
  reg [NP*NP-1:0] rot_low;

  always @(*) begin : rotation
    integer i, f;
    offer_any = offer_high | offer_low;
    rot_high  = {(NP * NP) {1'b0}};
    rot_low   = {(NP * NP) {1'b0}};
    for (f = 1; f <= LV; f = f + 1) begin
      for (i = 0; i < NP; i = i + 1) begin
        rot_high[(f-1)*NP+i] = i >= ptr[((f-1)*2)*PW+:PW];
        rot_low[(f-1)*NP+i]  = i >= ptr[((f-1)*2+1)*PW+:PW];
      end
    end
  end

  wire [   NP-1:0] sel;
  wire [   NP-1:0] sel_low;
  wire [NP*FW-1:0] sel_fcn;
  wire [NP*FW-1:0] sel_before;
  wire [   FW-1:0] used;

  jx_copy_sel_tail #(
      .NUM_PORTS(NP),
      .FCN_W    (FW),
      .MAX_CAP  (LV),
      .CAP_W    (FW)
  ) u_dut (
      .cap       (cap),
      .open_in   (open_in),
      .offer_any (offer_any),
      .offer_high(offer_high),
      .rot_high  (rot_high),
      .rot_low   (rot_low),
      .sel       (sel),
      .sel_low   (sel_low),
      .sel_fcn   (sel_fcn),
      .sel_before(sel_before),
      .used      (used)
  );

  // --------------------------------------------------------------------------
  // Reference, the walk visited one input at a time
  // --------------------------------------------------------------------------
  // Levels 3 to 1, at each level the high-class candidates in rotation from
  // their pointer, then the low-class ones.
  reg [   NP-1:0] ref_sel;
  reg [   NP-1:0] ref_low;
  reg [NP*FW-1:0] ref_fcn;
  reg [NP*FW-1:0] ref_before;
  reg [   FW-1:0] ref_used;

  always @(*) begin : walk
    integer f, c, step, i;
    reg [PW-1:0] at;
    reg          cand;
    ref_sel    = {NP{1'b0}};
    ref_low    = {NP{1'b0}};
    ref_fcn    = {(NP * FW) {1'b0}};
    ref_before = {(NP * FW) {1'b0}};
    ref_used   = {FW{1'b0}};
    for (f = LV; f >= 1; f = f - 1) begin
      for (c = 0; c < 2; c = c + 1) begin
        for (step = 0; step < NP; step = step + 1) begin
          at = ptr[((f-1)*2+c)*PW+:PW] + step[PW-1:0];
          i  = at;
          if (c == 0) cand = offer_high[i*NP+f-1];
          else cand = offer_low[i*NP+f-1] & ~offer_high[i*NP+f-1];
          if (open_in[i] && !ref_sel[i] && cand && ref_used + f[FW-1:0] <= cap) begin
            ref_sel[i] = 1'b1;
            ref_low[i] = c[0];
            ref_fcn[i*FW+:FW] = f[FW-1:0];
            ref_before[i*FW+:FW] = ref_used;
            ref_used = ref_used + f[FW-1:0];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(*) if (cap <= 3) assert (sel == ref_sel);
  always @(*) if (cap <= 3) assert (used == ref_used);
  always @(*) if (cap <= 3) assert ((sel_low & sel) == ref_low);
  always @(*) if (cap <= 3) assert (sel_fcn == ref_fcn);
  always @(*) if (cap <= 3) assert (sel_before == ref_before);

  // Keeps the clock port, which the flow needs, in use
  reg tick_reg = 1'b0;
  always @(posedge clk) tick_reg <= ~tick_reg;

endmodule
