// ============================================================================
// fakeram7_2048x39.v : simulation model of the ASAP7 2048x39 fakeram
// ============================================================================

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  localparam integer DEPTH = 2048;

  reg [38:0] mem[0:DEPTH-1];

  // Write or read, read data after the clock and held until the next read
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
