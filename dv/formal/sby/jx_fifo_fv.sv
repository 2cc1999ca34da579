// ============================================================================
// jx_fifo_fv.sv : formal wrapper of the flop FIFO
// ============================================================================

module jx_fifo_fv (
    input wire       clk,
    input wire       rst,
    input wire       s_valid,
    input wire [7:0] s_data,
    input wire       m_ready,
    input wire       watch_pick
);

  localparam integer WIDTH = 8;
  localparam integer DEPTH = 4;
  localparam integer COUNT_W = 3;

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [COUNT_W-1:0] count;

  jx_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // --------------------------------------------------------------------------
  // Reset at the start
  // --------------------------------------------------------------------------
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @(*) if (init_reg) assume (rst);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // --------------------------------------------------------------------------
  // Shadow count
  // --------------------------------------------------------------------------
  reg [COUNT_W-1:0] model_count_reg;
  always @(posedge clk) begin
    if (rst) model_count_reg <= {COUNT_W{1'b0}};
    else model_count_reg <= model_count_reg + push - pop;
  end

  // --------------------------------------------------------------------------
  // One tracked item, picked freely among the pushes
  // --------------------------------------------------------------------------
  reg                watch_reg;
  reg                watch_done_reg;
  reg  [  WIDTH-1:0] watch_data_reg;
  reg  [COUNT_W-1:0] ahead_reg;
  wire               watch_start = push && watch_pick && !watch_reg && !watch_done_reg;
  wire               watch_pop = watch_reg && pop && (ahead_reg == {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      watch_reg      <= 1'b0;
      watch_done_reg <= 1'b0;
      watch_data_reg <= {WIDTH{1'b0}};
      ahead_reg      <= {COUNT_W{1'b0}};
    end else if (watch_start) begin
      watch_reg      <= 1'b1;
      watch_data_reg <= s_data;
      ahead_reg      <= count - pop;
    end else if (watch_pop) begin
      watch_reg      <= 1'b0;
      watch_done_reg <= 1'b1;
    end else if (watch_reg && pop) begin
      ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(*) begin
    if (!init_reg && !rst) begin
      // count correct
      assert (count == model_count_reg);
      assert (count <= DEPTH);
      assert (s_ready == (count != DEPTH));
      assert (m_valid == (count != 0));
      // nothing lost: the tracked item is still stored
      if (watch_reg) assert (ahead_reg < count);
      // order kept, nothing corrupted or duplicated ahead of it
      if (watch_pop) assert (m_data == watch_data_reg);
    end
  end

endmodule
