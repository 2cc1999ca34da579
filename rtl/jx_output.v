// ============================================================================
// jx_output.v : delivery crossbar leg, resequencer and output buffer
// ============================================================================

`include "jx_defs.vh"

module jx_output (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 sc_start,
    input  wire [               `JX_PHASE_W-1:0] sc_phase,

    // Configuration
    input  wire [                          15:0] cfg_loss_timeout,

    // Match for this output, held for the delivery cycle
    input  wire                                 in_valid,
    input  wire [                `JX_PORT_W-1:0] in_src,
    input  wire                                 in_class,

    // Delivery buses of every middle buffer
    input  wire [             `JX_NUM_PORTS-1:0] mb_dl_valid,
    input  wire [`JX_NUM_PORTS*`JX_PORT_W-1:0]  mb_dl_input,
    input  wire [             `JX_NUM_PORTS-1:0] mb_dl_class,
    input  wire [ `JX_NUM_PORTS*`JX_SEQ_W-1:0]  mb_dl_seq,
    input  wire [             `JX_NUM_PORTS-1:0] mb_dl_anon,
    input  wire [             `JX_NUM_PORTS-1:0] mb_dl_word_valid,
    input  wire [`JX_NUM_PORTS*`JX_WORD_W-1:0]  mb_dl_word,
    input  wire [             `JX_NUM_PORTS-1:0] mb_dl_word_kill,

    // Expected-number broadcast
    output wire                                 bc_valid,
    output wire [                `JX_PORT_W-1:0] bc_input,
    output wire                                 bc_class,
    output wire [                 `JX_SEQ_W-1:0] bc_expected,

    // Head reports gathered over the middle buffers
    input  wire                                 head_ahead_any,
    input  wire [                           1:0] head_ok_any,

    // Credit return to the matcher
    output wire                                 cr_valid,
    output wire                                 cr_class,

    // Egress read port
    output wire [                           1:0] eg_avail,
    input  wire                                 eg_req,
    input  wire                                 eg_req_class,
    output wire                                 eg_word_valid,
    output wire [                `JX_DATA_W-1:0] eg_word,
    output wire                                 eg_word_bad,

    // Error injection and events
    input  wire                                 inj_single,
    input  wire                                 inj_double,
    output wire                                 evt_kill,
    output wire                                 evt_loss,
    output wire                                 evt_late,
    output wire                                 evt_ecc_corr,
    output wire                                 evt_ecc_uncorr,
    output wire                                 evt_fatal
);

  assign bc_valid       = 1'b0;
  assign bc_input       = {`JX_PORT_W{1'b0}};
  assign bc_class       = 1'b0;
  assign bc_expected    = {`JX_SEQ_W{1'b0}};
  assign cr_valid       = 1'b0;
  assign cr_class       = 1'b0;
  assign eg_avail       = 2'b00;
  assign eg_word_valid  = 1'b0;
  assign eg_word        = {`JX_DATA_W{1'b0}};
  assign eg_word_bad    = 1'b0;
  assign evt_kill       = 1'b0;
  assign evt_loss       = 1'b0;
  assign evt_late       = 1'b0;
  assign evt_ecc_corr   = 1'b0;
  assign evt_ecc_uncorr = 1'b0;
  assign evt_fatal      = 1'b0;

endmodule
