// ============================================================================
// jx_egress.v : egress scheduler, downstream credits and AXI source
// ============================================================================

`include "jx_defs.vh"

module jx_egress (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  sc_start,
    input  wire [`JX_PHASE_W-1:0] sc_phase,

    // Configuration
    input  wire [           7:0] cfg_weight,
    input  wire                  cfg_credit_load,
    input  wire [          15:0] cfg_credit_value,

    // Output buffer read port
    input  wire [           1:0] ob_avail,
    output wire                  ob_req,
    output wire                  ob_req_class,
    input  wire                  ob_word_valid,
    input  wire [`JX_DATA_W-1:0] ob_word,
    input  wire                  ob_word_bad,

    // AXI4-Stream source
    output wire [ `JX_AXI_W-1:0] m_axis_tdata,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,
    output wire                  m_axis_tlast,
    output wire                  m_axis_tuser,

    // Downstream credit pulses, bit per class
    input  wire [           1:0] credit_return,

    // Events
    output wire                  evt_valid,
    output wire                  evt_class,
    output wire                  evt_bad
);

  assign ob_req        = 1'b0;
  assign ob_req_class  = 1'b0;
  assign m_axis_tdata  = {`JX_AXI_W{1'b0}};
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tlast  = 1'b0;
  assign m_axis_tuser  = 1'b0;
  assign evt_valid     = 1'b0;
  assign evt_class     = 1'b0;
  assign evt_bad       = 1'b0;

endmodule
