// ============================================================================
// jx_secded_enc.v : extended Hamming SEC-DED encoder
// ============================================================================

`include "jx_defs.vh"

module jx_secded_enc #(
    parameter integer DATA_W  = 64,
    // Derived from DATA_W, never overridden
    parameter integer CHECK_W = `JX_SECDED_CHECK_W(DATA_W)
) (
    input  wire [ DATA_W-1:0] data_in,
    output wire [CHECK_W-1:0] check_out
);

  // --------------------------------------------------------------------------
  // Code geometry
  // --------------------------------------------------------------------------
  // Codeword position (1-based) of data bit index, skipping powers of two
  function integer data_pos;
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
      data_pos = pos;
    end
  endfunction

  localparam integer HAM_W = CHECK_W - 1;

  // --------------------------------------------------------------------------
  // Hamming checks
  // --------------------------------------------------------------------------
  wire [HAM_W-1:0] contrib[0:DATA_W-1];

  genvar gi;
  generate
    for (gi = 0; gi < DATA_W; gi = gi + 1) begin : g_contrib
      localparam integer POS = data_pos(gi);
      assign contrib[gi] = {HAM_W{data_in[gi]}} & POS[HAM_W-1:0];
    end
  endgenerate

  reg [HAM_W-1:0] ham;
  integer i;
  always @* begin
    ham = {HAM_W{1'b0}};
    for (i = 0; i < DATA_W; i = i + 1) ham = ham ^ contrib[i];
  end

  // Overall parity
  assign check_out = {(^data_in) ^ (^ham), ham};

endmodule
