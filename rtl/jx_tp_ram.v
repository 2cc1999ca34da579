// ============================================================================
// jx_tp_ram.v : two-port RAM wrapper, one read and one write
// ============================================================================

module jx_tp_ram #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

`ifdef JX_ASAP7_MACROS

  // --------------------------------------------------------------------------
  // ASAP7 register-file tiling
  // --------------------------------------------------------------------------
  // One macro holds 128 words, so DEPTH is at most 128 in this mapping
  localparam integer TILE_W = 64;
  localparam integer TILE_ADDR_W = 7;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;

  wire [ COLS*TILE_W-1:0] wdata_pad = {{(COLS * TILE_W - WIDTH) {1'b0}}, wdata};
  wire [ COLS*TILE_W-1:0] rdata_pad;
  wire [TILE_ADDR_W-1:0] raddr_tile = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, raddr};
  wire [TILE_ADDR_W-1:0] waddr_tile = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, waddr};

  genvar gc;
  generate
    for (gc = 0; gc < COLS; gc = gc + 1) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr_tile),
          .rdata_out(rdata_pad[gc*TILE_W+:TILE_W]),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr_tile),
          .wdata_in (wdata_pad[gc*TILE_W+:TILE_W]),
          .wmask_in ({TILE_W{1'b1}})
      );
    end
  endgenerate

  assign rdata = rdata_pad[WIDTH-1:0];

`else

  // --------------------------------------------------------------------------
  // Behavioral model
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
  end

  // A read of the address written in the same cycle returns an undefined
  // word, so the model returns X and any use of it shows up in simulation.
  always @(posedge clk) begin
    if (re) begin
      if (we && (raddr == waddr)) rdata_reg <= {WIDTH{1'bx}};
      else rdata_reg <= mem[raddr];
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
