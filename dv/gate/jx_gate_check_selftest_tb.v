// ============================================================================
// jx_gate_check_selftest_tb.v : macro access checkers on known violations
// ============================================================================

`timescale 1ns / 1ps

module jx_gate_check_selftest_tb;

  reg clk = 1'b0;
  reg checks_on = 1'b0;

  always #0.833 clk = ~clk;

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------
  reg         rf_ren;
  reg  [ 6:0] rf_raddr;
  reg         rf_wen;
  reg  [ 6:0] rf_waddr;
  wire [63:0] rf_rdata;

  fakeregfile_128x64 u_regfile (
      .rclk     (clk),
      .ren_in   (rf_ren),
      .raddr_in (rf_raddr),
      .rdata_out(rf_rdata),
      .wclk     (clk),
      .wen_in   (rf_wen),
      .waddr_in (rf_waddr),
      .wdata_in ({64{1'b1}}),
      .wmask_in ({64{1'b1}})
  );

  reg         big_ce;
  reg         big_we;
  reg  [10:0] big_addr;
  wire [38:0] big_rdata;

  fakeram7_2048x39 u_big (
      .clk    (clk),
      .ce_in  (big_ce),
      .we_in  (big_we),
      .addr_in(big_addr),
      .wd_in  ({39{1'b1}}),
      .rd_out (big_rdata)
  );

  reg         small_ce;
  reg         small_we;
  reg  [ 6:0] small_addr;
  wire [63:0] small_rdata;

  fakeram7_128x64 u_small (
      .clk    (clk),
      .ce_in  (small_ce),
      .we_in  (small_we),
      .addr_in(small_addr),
      .wd_in  ({64{1'b1}}),
      .rd_out (small_rdata)
  );

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Pins are driven at the falling edge. Every step below is one cycle.
  task idle;
    begin
      rf_ren     = 1'b0;
      rf_wen     = 1'b0;
      rf_raddr   = 7'bx;
      rf_waddr   = 7'bx;
      big_ce     = 1'b0;
      big_we     = 1'bx;
      big_addr   = 11'bx;
      small_ce   = 1'b0;
      small_we   = 1'bx;
      small_addr = 7'bx;
    end
  endtask

  initial begin
    // Unknown pins before the checkers start
    rf_ren     = 1'bx;
    rf_wen     = 1'bx;
    big_ce     = 1'bx;
    small_ce   = 1'bx;
    repeat (2) @(negedge clk);
    idle;
    checks_on = 1'b1;
    @(negedge clk);

    // Legal accesses, which must not fire
    rf_wen   = 1'b1;
    rf_waddr = 7'd5;
    rf_ren   = 1'b1;
    rf_raddr = 7'd6;
    big_ce   = 1'b1;
    big_we   = 1'b1;
    big_addr = 11'd100;
    small_ce   = 1'b1;
    small_we   = 1'b0;
    small_addr = 7'd3;
    @(negedge clk);
    idle;
    rf_ren   = 1'b1;
    rf_raddr = 7'd5;
    big_ce   = 1'b1;
    big_we   = 1'b0;
    big_addr = 11'd100;
    @(negedge clk);
    idle;
    @(negedge clk);
    $display("legal accesses done at %0t", $time);

    // One violation of each rule
    rf_wen   = 1'b1;
    rf_waddr = 7'd9;
    rf_ren   = 1'b1;
    rf_raddr = 7'd9;
    @(negedge clk);
    idle;
    big_ce = 1'bx;
    @(negedge clk);
    idle;
    big_ce = 1'b1;
    big_we = 1'bx;
    big_addr = 11'd7;
    @(negedge clk);
    idle;
    small_ce   = 1'b1;
    small_we   = 1'b1;
    small_addr = 7'b000x000;
    @(negedge clk);
    idle;
    @(negedge clk);
    $display("violations done at %0t", $time);
    $finish;
  end

endmodule
