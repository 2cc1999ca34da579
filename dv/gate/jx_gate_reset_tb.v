// ============================================================================
// jx_gate_reset_tb.v : netlist reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module jx_gate_reset_tb;

  localparam integer PORTS = `JX_GATE_PORTS;
  localparam integer AXI_W = 256;
  localparam integer RESET_CYCLES = 64;
  localparam integer RUN_CYCLES = 2000;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------
  reg clk = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'b0;
  reg presetn = 1'b0;

  // Start of the macro access checkers (JX_GATE_CHECK_ON)
  reg checks_on = 1'b0;

  always #0.833 clk = ~clk;
  always #5.003 pclk = ~pclk;

  // --------------------------------------------------------------------------
  // Device
  // --------------------------------------------------------------------------
  wire [      PORTS-1:0] s_axis_tready;
  wire [PORTS*AXI_W-1:0] m_axis_tdata;
  wire [      PORTS-1:0] m_axis_tvalid;
  wire [      PORTS-1:0] m_axis_tlast;
  wire [      PORTS-1:0] m_axis_tuser;
  wire [    PORTS*2-1:0] xoff;
  wire [           31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire                   irq;

  jx_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .s_axis_tdata ({(PORTS * AXI_W) {1'b0}}),
      .s_axis_tvalid({PORTS{1'b0}}),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast ({PORTS{1'b0}}),
      .s_axis_tuser ({PORTS{1'b0}}),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready({PORTS{1'b1}}),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .xoff         (xoff),
      .credit_return({(PORTS * 2) {1'b0}}),
      .slot_sync    (1'b0),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (16'h0000),
      .pwdata       (32'h0000_0000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // --------------------------------------------------------------------------
  // Control output check
  // --------------------------------------------------------------------------
  // The data buses (m_axis_tdata, prdata) are left out because they carry
  // RAM contents that are unknown until written.
  wire [6*PORTS+2:0] control = {
    s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, xoff, pready, pslverr, irq
  };

  integer failures = 0;
  integer checks = 0;

  task check_known(input [8*16-1:0] phase);
    begin
      checks = checks + 1;
      if (^control === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10) begin
          $display("FAIL %0s at %0t: tready %b tvalid %b tlast %b tuser %b xoff %b pready %b pslverr %b irq %b",
                   phase, $time, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, xoff,
                   pready, pslverr, irq);
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  integer cycle;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);

    // Late in reset, after the synchronizers have settled
    checks_on = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check_known("in reset");
    end

    @(negedge pclk);
    presetn = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (failures == 0) begin
      $display("PASS: %0d control outputs known in %0d checks after %0d reset cycles",
               6 * PORTS + 3, checks, RESET_CYCLES);
      $finish;
    end
    $display("FAIL: %0d of %0d checks found an unknown control output", failures, checks);
    $fatal(1);
  end

endmodule
