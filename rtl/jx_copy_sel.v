// ============================================================================
// jx_copy_sel.v : largest-FCN-first copy selector
// ============================================================================

`include "jx_defs.vh"

module jx_copy_sel (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire                                    sc_start,
    input  wire [                  `JX_PHASE_W-1:0] sc_phase,

    // Configuration
    input  wire                                    cfg_age_enable,
    input  wire [                             11:0] cfg_hold_limit,

    // Queue state from the input buffer managers
    input  wire [                `JX_NUM_PORTS-1:0] enq_valid,
    input  wire [  `JX_NUM_PORTS*`JX_QUEUE_W-1:0]  enq_queue,
    input  wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0] queue_aged,

    // Middle buffer releases and unused reservations
    input  wire [                `JX_NUM_PORTS-1:0] mb_release,
    input  wire [                `JX_NUM_PORTS-1:0] alloc_unused,

    // Decision, updated at sc_start and held for one scheduling cycle
    output wire [                `JX_NUM_PORTS-1:0] dec_valid,
    output wire [  `JX_NUM_PORTS*`JX_QUEUE_W-1:0]  dec_queue,
    output wire [    `JX_NUM_PORTS*`JX_FCN_W-1:0]  dec_offset,
    output wire [                `JX_PORT_W-1:0]   dec_ptr,
    output wire [                `JX_NUM_PORTS-1:0] dec_avail,
    output wire [                  `JX_FCN_W-1:0]  dec_total,

    // Events
    output wire                                    evt_hold
);

  assign dec_valid  = {`JX_NUM_PORTS{1'b0}};
  assign dec_queue  = {(`JX_NUM_PORTS * `JX_QUEUE_W) {1'b0}};
  assign dec_offset = {(`JX_NUM_PORTS * `JX_FCN_W) {1'b0}};
  assign dec_ptr    = {`JX_PORT_W{1'b0}};
  assign dec_avail  = {`JX_NUM_PORTS{1'b0}};
  assign dec_total  = {`JX_FCN_W{1'b0}};
  assign evt_hold   = 1'b0;

endmodule
