// ============================================================================
// jx_mid_buf.v : middle buffer with 32 virtual output queues
// ============================================================================

`include "jx_defs.vh"

module jx_mid_buf (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire                                 sc_start,
    input  wire [               `JX_PHASE_W-1:0] sc_phase,

    // Copy in
    input  wire                                 cp_valid,
    input  wire [                `JX_PORT_W-1:0] cp_output,
    input  wire                                 cp_class,
    input  wire [                `JX_PORT_W-1:0] cp_input,
    input  wire [                 `JX_SEQ_W-1:0] cp_seq,
    input  wire                                 cp_word_valid,
    input  wire [                `JX_WORD_W-1:0] cp_word,
    input  wire                                 cp_word_poison,

    // Grant, held for the delivery cycle
    input  wire                                 gnt_valid,
    input  wire [                `JX_PORT_W-1:0] gnt_output,
    input  wire                                 gnt_class,

    // Delivery out
    output wire                                 dl_valid,
    output wire [                `JX_PORT_W-1:0] dl_input,
    output wire                                 dl_class,
    output wire [                 `JX_SEQ_W-1:0] dl_seq,
    output wire                                 dl_anon,
    output wire                                 dl_word_valid,
    output wire [                `JX_WORD_W-1:0] dl_word,
    output wire                                 dl_word_kill,

    // Expected-number broadcasts, one per output
    input  wire [             `JX_NUM_PORTS-1:0] bc_valid,
    input  wire [`JX_NUM_PORTS*`JX_PORT_W-1:0]  bc_input,
    input  wire [             `JX_NUM_PORTS-1:0] bc_class,
    input  wire [ `JX_NUM_PORTS*`JX_SEQ_W-1:0]  bc_expected,

    // Head flags, bit class * NUM_PORTS + output
    output wire [            `JX_NUM_QUEUES-1:0] reserve_ok,
    output wire [             `JX_NUM_PORTS-1:0] head_ahead,
    output wire [            `JX_CELL_CNT_W-1:0] occupancy,

    // Error injection and events
    input  wire                                 inj_single,
    input  wire                                 inj_double,
    output wire                                 evt_ecc_corr,
    output wire                                 evt_ecc_uncorr,
    output wire                                 evt_fatal
);

  assign dl_valid       = 1'b0;
  assign dl_input       = {`JX_PORT_W{1'b0}};
  assign dl_class       = 1'b0;
  assign dl_seq         = {`JX_SEQ_W{1'b0}};
  assign dl_anon        = 1'b0;
  assign dl_word_valid  = 1'b0;
  assign dl_word        = {`JX_WORD_W{1'b0}};
  assign dl_word_kill   = 1'b0;
  assign reserve_ok     = {`JX_NUM_QUEUES{1'b0}};
  assign head_ahead     = {`JX_NUM_PORTS{1'b0}};
  assign occupancy      = {`JX_CELL_CNT_W{1'b0}};
  assign evt_ecc_corr   = 1'b0;
  assign evt_ecc_uncorr = 1'b0;
  assign evt_fatal      = 1'b0;

endmodule
