// ============================================================================
// jx_word_dec.v : eight-lane (72,64) decoder for a 576-bit word
// ============================================================================

`include "jx_defs.vh"

module jx_word_dec (
    input  wire [`JX_WORD_W-1:0] word_in,
    output wire [`JX_WORD_W-1:0] word_out,
    output wire                  err_corr,
    output wire                  err_uncorr
);

  wire [`JX_CHECK_W-1:0] check_fixed;
  wire [ `JX_DATA_W-1:0] data_fixed;
  wire [  `JX_LANES-1:0] lane_corr;
  wire [  `JX_LANES-1:0] lane_uncorr;

  genvar gl;
  generate
    for (gl = 0; gl < `JX_LANES; gl = gl + 1) begin : g_lane
      jx_secded_dec #(
          .DATA_W(`JX_LANE_W)
      ) u_dec (
          .data_in   (word_in[gl*`JX_LANE_W+:`JX_LANE_W]),
          .check_in  (word_in[`JX_DATA_W+gl*8+:8]),
          .data_out  (data_fixed[gl*`JX_LANE_W+:`JX_LANE_W]),
          .check_out (check_fixed[gl*8+:8]),
          .err_corr  (lane_corr[gl]),
          .err_uncorr(lane_uncorr[gl])
      );
    end
  endgenerate

  assign word_out   = {check_fixed, data_fixed};
  assign err_corr   = |lane_corr;
  assign err_uncorr = |lane_uncorr;

endmodule
