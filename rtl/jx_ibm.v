// ============================================================================
// jx_ibm.v : input buffer manager, cell store and FCN queues
// ============================================================================

`include "jx_defs.vh"

module jx_ibm (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          sc_start,
    input  wire [       `JX_PHASE_W-1:0] sc_phase,
    input  wire [    `JX_SC_COUNT_W-1:0] sc_count,

    // Configuration
    input  wire [                  11:0] cfg_age_limit,

    // Free list
    output wire                          free_valid,
    output wire [        `JX_CELL_W-1:0] free_cell,
    input  wire                          free_take,

    // Word writes from the ingress port
    input  wire                          s_ibw_valid,
    output wire                          s_ibw_ready,
    input  wire [        `JX_CELL_W-1:0] s_ibw_cell,
    input  wire [    `JX_WORD_IDX_W-1:0] s_ibw_word,
    input  wire [        `JX_WORD_W-1:0] s_ibw_data,

    // Enqueue and release
    input  wire                          enq_valid,
    input  wire [        `JX_CELL_W-1:0] enq_cell,
    input  wire                          enq_class,
    input  wire [         `JX_FCN_W-1:0] enq_fcn,
    input  wire [     `JX_NUM_PORTS-1:0] enq_fanout,
    input  wire                          rel_valid,
    input  wire [        `JX_CELL_W-1:0] rel_cell,
    output wire [                  15:0] count,

    // Queue state to the copy selector
    output wire                          sel_enq_valid,
    output wire [       `JX_QUEUE_W-1:0] sel_enq_queue,
    output wire [  `JX_NUM_QUEUES-1:0]   queue_aged,

    // Decision, held for the allocation cycle
    input  wire                          dq_valid,
    input  wire [       `JX_QUEUE_W-1:0] dq_queue,
    output wire [     `JX_NUM_PORTS-1:0] head_fanout,

    // Cell read in the copy cycle
    output wire                          rd_word_valid,
    output wire [        `JX_WORD_W-1:0] rd_word,
    output wire                          rd_word_poison,

    // Error injection and events
    input  wire                          inj_single,
    input  wire                          inj_double,
    output wire                          evt_ecc_corr,
    output wire                          evt_ecc_uncorr,
    output wire                          evt_fatal
);

  assign free_valid     = 1'b0;
  assign free_cell      = {`JX_CELL_W{1'b0}};
  assign s_ibw_ready    = 1'b0;
  assign count          = 16'd0;
  assign sel_enq_valid  = 1'b0;
  assign sel_enq_queue  = {`JX_QUEUE_W{1'b0}};
  assign queue_aged     = {`JX_NUM_QUEUES{1'b0}};
  assign head_fanout    = {`JX_NUM_PORTS{1'b0}};
  assign rd_word_valid  = 1'b0;
  assign rd_word        = {`JX_WORD_W{1'b0}};
  assign rd_word_poison = 1'b0;
  assign evt_ecc_corr   = 1'b0;
  assign evt_ecc_uncorr = 1'b0;
  assign evt_fatal      = 1'b0;

endmodule
