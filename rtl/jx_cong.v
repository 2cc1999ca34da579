// ============================================================================
// jx_cong.v : admitted-copy counts and dynamic congestion threshold
// ============================================================================

`include "jx_defs.vh"

module jx_cong (
    input  wire                                    clk,
    input  wire                                    rst,

    // Configuration, threshold factor 2^(cfg_shift - 3)
    input  wire [                             2:0] cfg_shift,

    // Admissions, one per ingress port
    input  wire [                `JX_NUM_PORTS-1:0] adm_valid,
    input  wire [                `JX_NUM_PORTS-1:0] adm_class,
    input  wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0]  adm_fanout,

    // Deliveries into the output buffers, one per output
    input  wire [                `JX_NUM_PORTS-1:0] dlv_valid,
    input  wire [                `JX_NUM_PORTS-1:0] dlv_class,

    // Congested (output, class), bit class * NUM_PORTS + output
    output wire [              `JX_NUM_QUEUES-1:0] cong_mask
);

  assign cong_mask = {`JX_NUM_QUEUES{1'b0}};

endmodule
