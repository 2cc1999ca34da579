// ============================================================================
// jx_popcount.v : number of set bits, balanced adder tree
// ============================================================================

module jx_popcount #(
    parameter integer WIDTH   = 8,
    parameter integer COUNT_W = $clog2(WIDTH + 1)
) (
    input  wire [  WIDTH-1:0] bits,
    output wire [COUNT_W-1:0] count
);

  localparam integer LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODES = 2 * LEAVES - 1;

  // Heap order, node n at slot n - 1 with children 2n and 2n + 1
  wire [NODES*COUNT_W-1:0] tree;

  genvar gn;
  generate
    for (gn = 1; gn <= NODES; gn = gn + 1) begin : g_node
      if (gn >= LEAVES + WIDTH) begin : g_pad
        assign tree[(gn-1)*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end else if (gn >= LEAVES) begin : g_leaf
        assign tree[(gn-1)*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, bits[gn-LEAVES]};
      end else begin : g_sum
        assign tree[(gn-1)*COUNT_W+:COUNT_W] = tree[(2*gn-1)*COUNT_W+:COUNT_W] +
            tree[(2*gn)*COUNT_W+:COUNT_W];
      end
    end
  endgenerate

  assign count = tree[COUNT_W-1:0];

endmodule
