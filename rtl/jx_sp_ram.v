// ============================================================================
// jx_sp_ram.v : single-port RAM wrapper
// ============================================================================

module jx_sp_ram #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 576,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef JX_ASAP7_MACROS

  // --------------------------------------------------------------------------
  // ASAP7 fakeram tiling
  // --------------------------------------------------------------------------
  localparam integer TILE_W = (DEPTH <= 128) ? 64 : 39;
  localparam integer TILE_DEPTH = (DEPTH <= 128) ? 128 : 2048;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam integer ROW_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;

  wire [COLS*TILE_W-1:0] wdata_pad = {{(COLS * TILE_W - WIDTH) {1'b0}}, wdata};
  wire [COLS*TILE_W-1:0] row_rdata                                             [0:ROWS-1];
  wire [TILE_ADDR_W-1:0] addr_tile;
  wire [      ROW_W-1:0] addr_row;

  // Tile address and row from the address bits
  generate
    if (ADDR_W > TILE_ADDR_W) begin : g_rows
      assign addr_tile = addr[TILE_ADDR_W-1:0];
      assign addr_row  = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign addr_tile = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
      assign addr_row  = {ROW_W{1'b0}};
    end
  endgenerate

  genvar gr, gc;
  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
      localparam [ROW_W-1:0] ROW = gr;
      wire row_sel = (ROWS == 1) || (addr_row == ROW);
      for (gc = 0; gc < COLS; gc = gc + 1) begin : g_col
        if (TILE_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (ce && row_sel),
              .we_in  (we),
              .addr_in(addr_tile),
              .wd_in  (wdata_pad[gc*TILE_W+:TILE_W]),
              .rd_out (row_rdata[gr][gc*TILE_W+:TILE_W])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ce && row_sel),
              .we_in  (we),
              .addr_in(addr_tile),
              .wd_in  (wdata_pad[gc*TILE_W+:TILE_W]),
              .rd_out (row_rdata[gr][gc*TILE_W+:TILE_W])
          );
        end
      end
    end
  endgenerate

  // Row of the last read
  generate
    if (ROWS > 1) begin : g_row_mux
      reg [ROW_W-1:0] row_reg;

      always @(posedge clk) begin
        if (ce && !we) row_reg <= addr_row;
      end

      assign rdata = row_rdata[row_reg][WIDTH-1:0];
    end else begin : g_row_only
      assign rdata = row_rdata[0][WIDTH-1:0];
    end
  endgenerate

`else

  // --------------------------------------------------------------------------
  // Behavioral model
  // --------------------------------------------------------------------------
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (ce) begin
      if (we) mem[addr] <= wdata;
      else rdata_reg <= mem[addr];
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
