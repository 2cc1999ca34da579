// ============================================================================
// fakeregfile_128x64.v : simulation model of the ASAP7 128x64 register file
// ============================================================================

// Written from the pins and timing arcs of the platform's Liberty and LEF
// views, because the platform ships no Verilog model of this macro. Read data
// follows the rising edge of rclk and holds until the next read. A read of
// the word written in the same cycle is undefined and returns X.
module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam integer DEPTH = 128;

  reg     [63:0] mem        [0:DEPTH-1];
  integer        bit_index;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) mem[waddr_in][bit_index] <= wdata_in[bit_index];
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (raddr_in == waddr_in)) rdata_out <= 64'bx;
      else rdata_out <= mem[raddr_in];
    end
  end

endmodule
