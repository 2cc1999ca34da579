// ============================================================================
// jx_word_enc.v : eight-lane (72,64) encoder for a 576-bit word
// ============================================================================

`include "jx_defs.vh"

module jx_word_enc (
    input  wire [`JX_DATA_W-1:0] data_in,
    output wire [`JX_WORD_W-1:0] word_out
);

  wire [`JX_CHECK_W-1:0] check;

  genvar gl;
  generate
    for (gl = 0; gl < `JX_LANES; gl = gl + 1) begin : g_lane
      jx_secded_enc #(
          .DATA_W(`JX_LANE_W)
      ) u_enc (
          .data_in  (data_in[gl*`JX_LANE_W+:`JX_LANE_W]),
          .check_out(check[gl*8+:8])
      );
    end
  endgenerate

  assign word_out = {check, data_in};

endmodule
