// ============================================================================
// jx_secded_dec.v : extended Hamming SEC-DED decoder and corrector
// ============================================================================

`include "jx_defs.vh"

module jx_secded_dec #(
    parameter integer DATA_W  = 64,
    // Derived from DATA_W, never overridden
    parameter integer CHECK_W = `JX_SECDED_CHECK_W(DATA_W)
) (
    input  wire [ DATA_W-1:0] data_in,
    input  wire [CHECK_W-1:0] check_in,
    output reg  [ DATA_W-1:0] data_out,
    output reg  [CHECK_W-1:0] check_out,
    output reg                err_corr,
    output reg                err_uncorr
);

  // --------------------------------------------------------------------------
  // Code geometry
  // --------------------------------------------------------------------------
  function integer code_pos;
    input integer index;
    integer pos;
    integer seen;
    begin
      pos  = 0;
      seen = -1;
      while (seen < index) begin
        pos = pos + 1;
        if ((pos & (pos - 1)) != 0) seen = seen + 1;
      end
      code_pos = pos;
    end
  endfunction

  localparam integer HAM_W = CHECK_W - 1;

  // --------------------------------------------------------------------------
  // Syndrome
  // --------------------------------------------------------------------------
  wire [HAM_W-1:0] expected;
  wire             unused_parity;

  jx_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recode (
      .data_in  (data_in),
      .check_out({unused_parity, expected})
  );

  wire [ HAM_W-1:0] syndrome = expected ^ check_in[HAM_W-1:0];
  wire              parity_err = (^data_in) ^ (^check_in);
  wire              syndrome_one_hot = (syndrome & (syndrome - 1'b1)) == {HAM_W{1'b0}};

  // Per data bit position match
  wire [DATA_W-1:0] flip;

  genvar gi;
  generate
    for (gi = 0; gi < DATA_W; gi = gi + 1) begin : g_flip
      localparam integer POS = code_pos(gi);
      assign flip[gi] = (syndrome == POS[HAM_W-1:0]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------
  // A data position is never a power of two, so a flip bit is set only for a
  // correctable data error once the parity error is known. The flip mask is
  // applied without a priority chain to keep the data path short.
  wire any_flip = |flip;
  wire syndrome_zero = (syndrome == {HAM_W{1'b0}});
  wire single = parity_err && (syndrome_one_hot || any_flip);

  always @* begin
    data_out = data_in ^ (flip & {DATA_W{parity_err}});
    check_out[HAM_W-1:0] = check_in[HAM_W-1:0] ^ (syndrome & {HAM_W{parity_err && syndrome_one_hot}});
    check_out[HAM_W] = check_in[HAM_W] ^ (parity_err && syndrome_zero);
    err_corr = single;
    err_uncorr = !single && (parity_err || !syndrome_zero);
  end

endmodule
