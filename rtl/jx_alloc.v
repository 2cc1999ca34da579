// ============================================================================
// jx_alloc.v : middle-buffer allocator, sequence stamps and copy crossbar
// ============================================================================

`include "jx_defs.vh"

module jx_alloc (
    input  wire                                    clk,
    input  wire                                    rst,
    input  wire                                    sc_start,
    input  wire [                  `JX_PHASE_W-1:0] sc_phase,

    // Decision from the copy selector
    input  wire [                `JX_NUM_PORTS-1:0] dec_valid,
    input  wire [  `JX_NUM_PORTS*`JX_QUEUE_W-1:0]  dec_queue,
    input  wire [    `JX_NUM_PORTS*`JX_FCN_W-1:0]  dec_offset,
    input  wire [                `JX_PORT_W-1:0]   dec_ptr,
    input  wire [                `JX_NUM_PORTS-1:0] dec_avail,
    input  wire [                  `JX_FCN_W-1:0]  dec_total,

    // Head fanouts from the input buffer managers
    input  wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0]  head_fanout,

    // Cell words from the input buffer managers
    input  wire [                `JX_NUM_PORTS-1:0] ib_word_valid,
    input  wire [   `JX_NUM_PORTS*`JX_WORD_W-1:0]  ib_word,
    input  wire [                `JX_NUM_PORTS-1:0] ib_word_poison,

    // Copies to the middle buffers, one per buffer
    output wire [                `JX_NUM_PORTS-1:0] cp_valid,
    output wire [   `JX_NUM_PORTS*`JX_PORT_W-1:0]  cp_output,
    output wire [                `JX_NUM_PORTS-1:0] cp_class,
    output wire [   `JX_NUM_PORTS*`JX_PORT_W-1:0]  cp_input,
    output wire [    `JX_NUM_PORTS*`JX_SEQ_W-1:0]  cp_seq,
    output wire [                `JX_NUM_PORTS-1:0] cp_word_valid,
    output wire [   `JX_NUM_PORTS*`JX_WORD_W-1:0]  cp_word,
    output wire [                `JX_NUM_PORTS-1:0] cp_word_poison,

    // Reserved buffers left without a copy
    output wire [                `JX_NUM_PORTS-1:0] alloc_unused
);

  assign cp_valid       = {`JX_NUM_PORTS{1'b0}};
  assign cp_output      = {(`JX_NUM_PORTS * `JX_PORT_W) {1'b0}};
  assign cp_class       = {`JX_NUM_PORTS{1'b0}};
  assign cp_input       = {(`JX_NUM_PORTS * `JX_PORT_W) {1'b0}};
  assign cp_seq         = {(`JX_NUM_PORTS * `JX_SEQ_W) {1'b0}};
  assign cp_word_valid  = {`JX_NUM_PORTS{1'b0}};
  assign cp_word        = {(`JX_NUM_PORTS * `JX_WORD_W) {1'b0}};
  assign cp_word_poison = {`JX_NUM_PORTS{1'b0}};
  assign alloc_unused   = {`JX_NUM_PORTS{1'b0}};

endmodule
