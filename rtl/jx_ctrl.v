// ============================================================================
// jx_ctrl.v : APB slave, register file, counters and interrupts
// ============================================================================

`include "jx_defs.vh"

module jx_ctrl (
    // APB, pclk domain
    input  wire                                  pclk,
    input  wire                                  prst,
    input  wire                                  psel,
    input  wire                                  penable,
    input  wire                                  pwrite,
    input  wire [                          15:0] paddr,
    input  wire [                          31:0] pwdata,
    output wire [                          31:0] prdata,
    output wire                                  pready,
    output wire                                  pslverr,

    // Core domain
    input  wire                                  clk,
    input  wire                                  rst,
    output wire                                  irq,

    // Per-port configuration
    output wire [              `JX_NUM_PORTS-1:0] cfg_port_enable,
    output wire [            `JX_NUM_PORTS*8-1:0] cfg_class_map,
    output wire [            `JX_NUM_PORTS*8-1:0] cfg_port_limit,
    output wire [           `JX_NUM_PORTS*16-1:0] cfg_class_limit,
    output wire [           `JX_NUM_PORTS*16-1:0] cfg_xoff_on,
    output wire [           `JX_NUM_PORTS*16-1:0] cfg_xoff_off,
    output wire [            `JX_NUM_PORTS*8-1:0] cfg_eg_weight,
    output wire [              `JX_NUM_PORTS-1:0] cfg_credit_load,
    output wire [           `JX_NUM_PORTS*16-1:0] cfg_credit_value,

    // Global configuration
    output wire                                  cfg_age_enable,
    output wire [                          11:0] cfg_age_limit,
    output wire [                          11:0] cfg_hold_limit,
    output wire [                           2:0] cfg_cong_shift,
    output wire [                          13:0] cfg_out_class_limit,
    output wire [                          15:0] cfg_loss_timeout,
    output wire                                  cfg_lock_req,
    output wire                                  cfg_auto_realign,
    output wire [                           3:0] cfg_realign_count,

    // Group table access
    output wire                                  gt_req,
    output wire                                  gt_write,
    output wire                                  gt_active,
    output wire [                `JX_GROUP_W-1:0] gt_group,
    output wire [              `JX_NUM_PORTS-1:0] gt_wdata,
    input  wire                                  gt_ack,
    input  wire                                  gt_err,
    input  wire [              `JX_NUM_PORTS-1:0] gt_rdata,
    output wire                                  gt_commit,
    input  wire                                  gt_commit_busy,
    input  wire                                  gt_init_busy,

    // ECC error injection
    output wire                                  inj_gt_single,
    output wire                                  inj_gt_double,
    output wire [              `JX_NUM_PORTS-1:0] inj_ib_single,
    output wire [              `JX_NUM_PORTS-1:0] inj_ib_double,
    output wire [              `JX_NUM_PORTS-1:0] inj_mb_single,
    output wire [              `JX_NUM_PORTS-1:0] inj_mb_double,
    output wire [              `JX_NUM_PORTS-1:0] inj_ob_single,
    output wire [              `JX_NUM_PORTS-1:0] inj_ob_double,

    // Ingress events
    input  wire [              `JX_NUM_PORTS-1:0] ing_evt_valid,
    input  wire [              `JX_NUM_PORTS-1:0] ing_evt_class,
    input  wire [              `JX_NUM_PORTS-1:0] ing_evt_drop,
    input  wire [ `JX_NUM_PORTS*`JX_DROP_W-1:0]  ing_evt_reason,
    input  wire [              `JX_NUM_PORTS-1:0] ing_evt_pruned,
    input  wire [            `JX_NUM_PORTS*2-1:0] xoff,

    // Egress and output events
    input  wire [              `JX_NUM_PORTS-1:0] eg_evt_valid,
    input  wire [              `JX_NUM_PORTS-1:0] eg_evt_class,
    input  wire [              `JX_NUM_PORTS-1:0] eg_evt_bad,
    input  wire [              `JX_NUM_PORTS-1:0] out_evt_kill,
    input  wire [              `JX_NUM_PORTS-1:0] out_evt_loss,
    input  wire [              `JX_NUM_PORTS-1:0] out_evt_late,

    // ECC events
    input  wire                                  gt_ecc_corr,
    input  wire                                  gt_ecc_uncorr,
    input  wire [              `JX_NUM_PORTS-1:0] ib_ecc_corr,
    input  wire [              `JX_NUM_PORTS-1:0] ib_ecc_uncorr,
    input  wire [              `JX_NUM_PORTS-1:0] ib_fatal,
    input  wire [              `JX_NUM_PORTS-1:0] mb_ecc_corr,
    input  wire [              `JX_NUM_PORTS-1:0] mb_ecc_uncorr,
    input  wire [              `JX_NUM_PORTS-1:0] mb_fatal,
    input  wire [              `JX_NUM_PORTS-1:0] ob_ecc_corr,
    input  wire [              `JX_NUM_PORTS-1:0] ob_ecc_uncorr,
    input  wire [              `JX_NUM_PORTS-1:0] ob_fatal,

    // Timing and scheduler events
    input  wire                                  slot_locked,
    input  wire                                  slot_evt_misaligned,
    input  wire                                  slot_evt_stretch,
    input  wire                                  sel_evt_hold
);

  assign prdata              = 32'd0;
  assign pready              = 1'b1;
  assign pslverr             = 1'b0;
  assign irq                 = 1'b0;
  assign cfg_port_enable     = {`JX_NUM_PORTS{1'b0}};
  assign cfg_class_map       = {(`JX_NUM_PORTS * 8) {1'b0}};
  assign cfg_port_limit      = {(`JX_NUM_PORTS * 8) {1'b0}};
  assign cfg_class_limit     = {(`JX_NUM_PORTS * 16) {1'b0}};
  assign cfg_xoff_on         = {(`JX_NUM_PORTS * 16) {1'b0}};
  assign cfg_xoff_off        = {(`JX_NUM_PORTS * 16) {1'b0}};
  assign cfg_eg_weight       = {(`JX_NUM_PORTS * 8) {1'b0}};
  assign cfg_credit_load     = {`JX_NUM_PORTS{1'b0}};
  assign cfg_credit_value    = {(`JX_NUM_PORTS * 16) {1'b0}};
  assign cfg_age_enable      = 1'b0;
  assign cfg_age_limit       = 12'd0;
  assign cfg_hold_limit      = 12'd0;
  assign cfg_cong_shift      = 3'd0;
  assign cfg_out_class_limit = 14'd0;
  assign cfg_loss_timeout    = 16'd0;
  assign cfg_lock_req        = 1'b0;
  assign cfg_auto_realign    = 1'b0;
  assign cfg_realign_count   = 4'd0;
  assign gt_req              = 1'b0;
  assign gt_write            = 1'b0;
  assign gt_active           = 1'b0;
  assign gt_group            = {`JX_GROUP_W{1'b0}};
  assign gt_wdata            = {`JX_NUM_PORTS{1'b0}};
  assign gt_commit           = 1'b0;
  assign inj_gt_single       = 1'b0;
  assign inj_gt_double       = 1'b0;
  assign inj_ib_single       = {`JX_NUM_PORTS{1'b0}};
  assign inj_ib_double       = {`JX_NUM_PORTS{1'b0}};
  assign inj_mb_single       = {`JX_NUM_PORTS{1'b0}};
  assign inj_mb_double       = {`JX_NUM_PORTS{1'b0}};
  assign inj_ob_single       = {`JX_NUM_PORTS{1'b0}};
  assign inj_ob_double       = {`JX_NUM_PORTS{1'b0}};

endmodule
