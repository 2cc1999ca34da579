// ============================================================================
// jx_cover_dump.sv : writes coverage data from a bound module
// ============================================================================

module jx_cover_dump #(
    parameter integer PERIOD = 0
) (
    input wire clk
);

  import "DPI-C" function void jx_cover_write(input int final_call);

  integer cycles;

  // Some unit testbenches never call final(), so write every PERIOD cycles too
  initial cycles = 0;
  always @(posedge clk) begin
    if (PERIOD > 0) begin
      cycles = cycles + 1;
      if (cycles % PERIOD == 0) jx_cover_write(0);
    end
  end

  final jx_cover_write(1);

endmodule

`ifdef JX_COVER_BIND_TOP
bind jx_top jx_cover_dump u_cover_dump (.clk(clk));
`endif
`ifdef JX_COVER_BIND_COPY_SEL
bind jx_copy_sel jx_cover_dump u_cover_dump (.clk(clk));
`endif
`ifdef JX_COVER_BIND_OUTPUT
bind tb_output_top jx_cover_dump #(.PERIOD(1024)) u_cover_dump (.clk(clk));
`endif
`ifdef JX_COVER_BIND_EGRESS
bind jx_egress jx_cover_dump #(.PERIOD(1024)) u_cover_dump (.clk(clk));
`endif
