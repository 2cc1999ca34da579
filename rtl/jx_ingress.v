// ============================================================================
// jx_ingress.v : ingress port, header check, fanout and admission
// ============================================================================

`include "jx_defs.vh"

module jx_ingress (
    input  wire                          clk,
    input  wire                          rst,

    // AXI4-Stream sink
    input  wire [         `JX_AXI_W-1:0] s_axis_tdata,
    input  wire                          s_axis_tvalid,
    output wire                          s_axis_tready,
    input  wire                          s_axis_tlast,
    input  wire                          s_axis_tuser,

    // Configuration
    input  wire                          cfg_enable,
    input  wire [                   7:0] cfg_class_map,
    input  wire [                   7:0] cfg_port_limit,
    input  wire [                  15:0] cfg_class_limit,
    input  wire [                  15:0] cfg_xoff_on,
    input  wire [                  15:0] cfg_xoff_off,
    input  wire                          init_busy,

    // Group lookup
    output wire                          m_lookup_valid,
    input  wire                          m_lookup_ready,
    output wire [       `JX_GROUP_W-1:0] m_lookup_group,
    input  wire                          s_lookup_rsp_valid,
    input  wire [     `JX_NUM_PORTS-1:0] s_lookup_rsp_fanout,
    input  wire                          s_lookup_rsp_uncorr,

    // Congestion, bit class * NUM_PORTS + output
    input  wire [ 2*`JX_NUM_PORTS-1:0]   cong_mask,

    // Input buffer free list
    input  wire                          ib_free_valid,
    input  wire [        `JX_CELL_W-1:0] ib_free_cell,
    output wire                          ib_free_take,

    // Input buffer word writes
    output wire                          m_ibw_valid,
    input  wire                          m_ibw_ready,
    output wire [        `JX_CELL_W-1:0] m_ibw_cell,
    output wire [    `JX_WORD_IDX_W-1:0] m_ibw_word,
    output wire [        `JX_WORD_W-1:0] m_ibw_data,

    // Enqueue and release
    output wire                          ib_enq_valid,
    output wire [        `JX_CELL_W-1:0] ib_enq_cell,
    output wire                          ib_enq_class,
    output wire [         `JX_FCN_W-1:0] ib_enq_fcn,
    output wire [     `JX_NUM_PORTS-1:0] ib_enq_fanout,
    output wire                          ib_rel_valid,
    output wire [        `JX_CELL_W-1:0] ib_rel_cell,
    input  wire [                  15:0] ib_count,

    // Flow control to the line card, bit per class
    output wire [                   1:0] xoff,

    // Events, one per cell at its last beat
    output wire                          evt_valid,
    output wire                          evt_class,
    output wire                          evt_drop,
    output wire [         `JX_DROP_W-1:0] evt_reason,
    output wire                          evt_pruned
);

  assign s_axis_tready  = 1'b0;
  assign m_lookup_valid = 1'b0;
  assign m_lookup_group = {`JX_GROUP_W{1'b0}};
  assign ib_free_take   = 1'b0;
  assign m_ibw_valid    = 1'b0;
  assign m_ibw_cell     = {`JX_CELL_W{1'b0}};
  assign m_ibw_word     = {`JX_WORD_IDX_W{1'b0}};
  assign m_ibw_data     = {`JX_WORD_W{1'b0}};
  assign ib_enq_valid   = 1'b0;
  assign ib_enq_cell    = {`JX_CELL_W{1'b0}};
  assign ib_enq_class   = 1'b0;
  assign ib_enq_fcn     = {`JX_FCN_W{1'b0}};
  assign ib_enq_fanout  = {`JX_NUM_PORTS{1'b0}};
  assign ib_rel_valid   = 1'b0;
  assign ib_rel_cell    = {`JX_CELL_W{1'b0}};
  assign xoff           = 2'b00;
  assign evt_valid      = 1'b0;
  assign evt_class      = 1'b0;
  assign evt_drop       = 1'b0;
  assign evt_reason     = {`JX_DROP_W{1'b0}};
  assign evt_pruned     = 1'b0;

endmodule
