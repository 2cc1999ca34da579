// ============================================================================
// jx_fifo.v : synchronous flop FIFO with valid and ready
// ============================================================================

module jx_fifo #(
    parameter integer WIDTH   = 32,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [  WIDTH-1:0] mem                       [0:DEPTH-1];
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[COUNT_W-1:0]);
  assign m_valid = (count_reg != {COUNT_W{1'b0}});
  assign m_data  = mem[rd_ptr_reg];
  assign count   = count_reg;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push)
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      if (pop)
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (push) mem[wr_ptr_reg] <= s_data;
  end

endmodule
