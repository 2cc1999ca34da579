// ============================================================================
// jx_ctrl_apb.v : APB slave and request side of the register handshake
// ============================================================================

module jx_ctrl_apb (
    input  wire        pclk,
    input  wire        prst,
    input  wire        psel,
    // Completion is registered one cycle ahead, so a setup cycle and a
    // waiting access cycle are handled alike and penable is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // Core reset state and its echo
    input  wire hs_core_reset,
    output wire hs_reset_seen,

    // Handshake to the core domain
    output wire        hs_req,
    output wire [15:0] hs_addr,
    output wire [31:0] hs_wdata,
    output wire        hs_write,
    input  wire        hs_ack,
    input  wire [31:0] hs_rdata,
    input  wire        hs_err
);

  localparam integer ADDR_W = 16;
  localparam integer DATA_W = 32;

  // --------------------------------------------------------------------------
  // Synchronizers
  // --------------------------------------------------------------------------
  // The core reset synchronizer has no reset of its own, so that an APB
  // reset alone never hides a core reset and never disturbs the handshake.
  // The core holds its reset state until the echo below comes back, so a
  // core reset shorter than a pclk cycle is still seen here.
  wire core_rst_seen;
  wire ack_seen;

  jx_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b1)
  ) u_core_rst_sync (
      .clk     (pclk),
      .rst     (1'b0),
      .async_in(hs_core_reset),
      .sync_out(core_rst_seen)
  );

  jx_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk     (pclk),
      .rst     (core_rst_seen),
      .async_in(hs_ack),
      .sync_out(ack_seen)
  );

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------
  // The request level follows the core reset only. An APB reset leaves a
  // request in flight running to its end and drops the response, because
  // cutting it short could let the core take a stale request later.
  reg               req_reg;
  reg  [ADDR_W-1:0] addr_reg;
  reg  [DATA_W-1:0] wdata_reg;
  reg               write_reg;
  reg               pending_reg;
  reg               ready_reg;
  reg               slverr_reg;
  reg  [DATA_W-1:0] rdata_reg;

  wire              hs_idle;
  wire              load;
  wire              launch;
  wire              response;
  wire              fail_now;

  // The request word loads without prst, which rises asynchronously and
  // could stop only some of its 49 flops. Only req_reg can then resolve
  // either way, and the word that it carries is whole.
  assign hs_idle  = ~req_reg & ~ack_seen;
  assign load     = psel & ~ready_reg & ~pending_reg & hs_idle & ~core_rst_seen;
  assign launch   = psel & ~prst & ~ready_reg & ~pending_reg & hs_idle & ~core_rst_seen;
  assign response = req_reg & ack_seen;
  assign fail_now = psel & ~ready_reg & core_rst_seen;

  always @(posedge pclk) begin
    if (core_rst_seen) req_reg <= 1'b0;
    else if (launch) req_reg <= 1'b1;
    else if (response) req_reg <= 1'b0;
  end

  // Request word, held while the request is up
  always @(posedge pclk) begin
    if (load) begin
      addr_reg  <= paddr;
      wdata_reg <= pwdata;
      write_reg <= pwrite;
    end
  end

  // Reset echo, raised once the request is down
  reg echo_reg;

  always @(posedge pclk) begin
    if (prst) echo_reg <= 1'b0;
    else echo_reg <= core_rst_seen & ~req_reg;
  end

  // --------------------------------------------------------------------------
  // Transfer state
  // --------------------------------------------------------------------------
  always @(posedge pclk) begin
    if (prst || core_rst_seen) pending_reg <= 1'b0;
    else if (launch) pending_reg <= 1'b1;
    else if (response) pending_reg <= 1'b0;
  end

  // Completion, registered and one cycle long
  always @(posedge pclk) begin
    if (prst) begin
      ready_reg  <= 1'b0;
      slverr_reg <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
    end else if (fail_now) begin
      ready_reg  <= 1'b1;
      slverr_reg <= 1'b1;
      rdata_reg  <= {DATA_W{1'b0}};
    end else if (response && pending_reg && psel) begin
      ready_reg  <= 1'b1;
      slverr_reg <= hs_err;
      rdata_reg  <= hs_rdata;
    end else begin
      ready_reg  <= 1'b0;
      slverr_reg <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // APB output stage
  // --------------------------------------------------------------------------
  // The completion is launched again on the falling edge of pclk. The
  // minimum APB output delay is longer than the clock-to-output of a flop, and
  // half a pclk period still leaves the master most of its setup budget.
  reg              out_ready_reg;
  reg              out_slverr_reg;
  reg [DATA_W-1:0] out_rdata_reg;

  always @(negedge pclk) begin
    if (prst) begin
      out_ready_reg  <= 1'b0;
      out_slverr_reg <= 1'b0;
      out_rdata_reg  <= {DATA_W{1'b0}};
    end else begin
      out_ready_reg  <= ready_reg;
      out_slverr_reg <= slverr_reg;
      out_rdata_reg  <= rdata_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign prdata = out_rdata_reg;
  assign pready = out_ready_reg;
  assign pslverr = out_slverr_reg;
  assign hs_req = req_reg;
  assign hs_addr = addr_reg;
  assign hs_wdata = wdata_reg;
  assign hs_write = write_reg;
  assign hs_reset_seen = echo_reg;

endmodule
