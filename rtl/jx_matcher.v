// ============================================================================
// jx_matcher.v : stage-two wavefront matcher with output credits
// ============================================================================

`include "jx_defs.vh"

module jx_matcher (
    input  wire                                          clk,
    input  wire                                          rst,
    input  wire                                          sc_start,
    input  wire [                        `JX_PHASE_W-1:0] sc_phase,

    // Configuration, shared-pool limit per class
    input  wire [                                  13:0] cfg_class_limit,

    // Copies entering the middle buffers
    input  wire [                      `JX_NUM_PORTS-1:0] cp_valid,
    input  wire [         `JX_NUM_PORTS*`JX_PORT_W-1:0]  cp_output,
    input  wire [                      `JX_NUM_PORTS-1:0] cp_class,

    // Reserve eligibility, bit mb * NUM_QUEUES + class * NUM_PORTS + output
    input  wire [`JX_NUM_PORTS*`JX_NUM_QUEUES-1:0]       reserve_ok,

    // Credit returns from the outputs
    input  wire [                      `JX_NUM_PORTS-1:0] cr_valid,
    input  wire [                      `JX_NUM_PORTS-1:0] cr_class,

    // Match per middle buffer, updated at sc_start and held
    output wire [                      `JX_NUM_PORTS-1:0] gnt_valid,
    output wire [         `JX_NUM_PORTS*`JX_PORT_W-1:0]  gnt_output,
    output wire [                      `JX_NUM_PORTS-1:0] gnt_class,

    // The same match per output
    output wire [                      `JX_NUM_PORTS-1:0] out_valid,
    output wire [         `JX_NUM_PORTS*`JX_PORT_W-1:0]  out_src,
    output wire [                      `JX_NUM_PORTS-1:0] out_class
);

  assign gnt_valid  = {`JX_NUM_PORTS{1'b0}};
  assign gnt_output = {(`JX_NUM_PORTS * `JX_PORT_W) {1'b0}};
  assign gnt_class  = {`JX_NUM_PORTS{1'b0}};
  assign out_valid  = {`JX_NUM_PORTS{1'b0}};
  assign out_src    = {(`JX_NUM_PORTS * `JX_PORT_W) {1'b0}};
  assign out_class  = {`JX_NUM_PORTS{1'b0}};

endmodule
