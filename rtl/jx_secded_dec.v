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
  always @* begin
    data_out   = data_in;
    check_out  = check_in;
    err_corr   = 1'b0;
    err_uncorr = 1'b0;
    if (syndrome == {HAM_W{1'b0}}) begin
      if (parity_err) begin
        check_out[HAM_W] = ~check_in[HAM_W];
        err_corr         = 1'b1;
      end
    end else if (!parity_err) begin
      err_uncorr = 1'b1;
    end else if (syndrome_one_hot) begin
      check_out[HAM_W-1:0] = check_in[HAM_W-1:0] ^ syndrome;
      err_corr             = 1'b1;
    end else if (|flip) begin
      data_out = data_in ^ flip;
      err_corr = 1'b1;
    end else begin
      // Syndrome points past the codeword
      err_uncorr = 1'b1;
    end
  end

endmodule
