// ============================================================================
// jx_group_table.v : multicast group table with shadow and commit
// ============================================================================

`include "jx_defs.vh"

module jx_group_table (
    input  wire                                      clk,
    input  wire                                      rst,
    input  wire                                      sc_start,
    input  wire                                      slot_start,

    // Lookups, one port each
    input  wire [                  `JX_NUM_PORTS-1:0] lk_valid,
    output wire [                  `JX_NUM_PORTS-1:0] lk_ready,
    input  wire [    `JX_NUM_PORTS*`JX_GROUP_W-1:0]  lk_group,
    output wire [                  `JX_NUM_PORTS-1:0] rsp_valid,
    output wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0]    rsp_fanout,
    output wire [                  `JX_NUM_PORTS-1:0] rsp_uncorr,

    // Software access
    input  wire                                      sw_req,
    input  wire                                      sw_write,
    input  wire                                      sw_active,
    input  wire [                    `JX_GROUP_W-1:0] sw_group,
    input  wire [                  `JX_NUM_PORTS-1:0] sw_wdata,
    output wire                                      sw_ack,
    output wire                                      sw_err,
    output wire [                  `JX_NUM_PORTS-1:0] sw_rdata,
    input  wire                                      sw_commit,
    output wire                                      commit_busy,
    output wire                                      init_busy,

    // Error injection and events
    input  wire                                      inj_single,
    input  wire                                      inj_double,
    output wire                                      evt_ecc_corr,
    output wire                                      evt_ecc_uncorr
);

  assign lk_ready       = {`JX_NUM_PORTS{1'b0}};
  assign rsp_valid      = {`JX_NUM_PORTS{1'b0}};
  assign rsp_fanout     = {(`JX_NUM_PORTS * `JX_NUM_PORTS) {1'b0}};
  assign rsp_uncorr     = {`JX_NUM_PORTS{1'b0}};
  assign sw_ack         = 1'b0;
  assign sw_err         = 1'b0;
  assign sw_rdata       = {`JX_NUM_PORTS{1'b0}};
  assign commit_busy    = 1'b0;
  assign init_busy      = 1'b0;
  assign evt_ecc_corr   = 1'b0;
  assign evt_ecc_uncorr = 1'b0;

endmodule
