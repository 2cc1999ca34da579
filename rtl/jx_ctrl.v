// ============================================================================
// jx_ctrl.v : APB slave, register file, counters and interrupts
// ============================================================================

`include "jx_defs.vh"
`include "jx_reg_defs.vh"

module jx_ctrl (
    // APB, pclk domain
    input  wire        pclk,
    input  wire        prst,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // Core domain
    input  wire clk,
    input  wire rst,
    output wire irq,

    // Per-port configuration
    output wire [   `JX_NUM_PORTS-1:0] cfg_port_enable,
    output wire [ `JX_NUM_PORTS*8-1:0] cfg_class_map,
    output wire [ `JX_NUM_PORTS*8-1:0] cfg_port_limit,
    output wire [`JX_NUM_PORTS*16-1:0] cfg_class_limit,
    output wire [`JX_NUM_PORTS*16-1:0] cfg_xoff_on,
    output wire [`JX_NUM_PORTS*16-1:0] cfg_xoff_off,
    output wire [ `JX_NUM_PORTS*8-1:0] cfg_eg_weight,
    output wire [   `JX_NUM_PORTS-1:0] cfg_credit_load,
    output wire [`JX_NUM_PORTS*16-1:0] cfg_credit_value,

    // Global configuration
    output wire        cfg_age_enable,
    output wire [11:0] cfg_age_limit,
    output wire [11:0] cfg_hold_limit,
    output wire [ 2:0] cfg_cong_shift,
    output wire [13:0] cfg_out_class_limit,
    output wire [15:0] cfg_loss_timeout,
    output wire        cfg_lock_req,
    output wire        cfg_auto_realign,
    output wire [ 3:0] cfg_realign_count,

    // Group table access
    output wire                     gt_req,
    output wire                     gt_write,
    output wire                     gt_active,
    output wire [  `JX_GROUP_W-1:0] gt_group,
    output wire [`JX_NUM_PORTS-1:0] gt_wdata,
    input  wire                     gt_ack,
    input  wire                     gt_err,
    input  wire [`JX_NUM_PORTS-1:0] gt_rdata,
    output wire                     gt_commit,
    input  wire                     gt_commit_busy,
    input  wire                     gt_init_busy,

    // ECC error injection
    output wire                                       inj_gt_arm,
    output wire [`JX_NUM_PORTS*`JX_INJ_IB_ARRAYS-1:0] inj_ib_arm,
    output wire [`JX_NUM_PORTS*`JX_INJ_MB_ARRAYS-1:0] inj_mb_arm,
    output wire [  `JX_NUM_PORTS*`JX_INJ_OB_ARMS-1:0] inj_ob_arm,
    output wire [              `JX_INJ_PATTERN_W-1:0] inj_pattern,

    // Ingress events
    input wire [           `JX_NUM_PORTS-1:0] ing_evt_valid,
    input wire [           `JX_NUM_PORTS-1:0] ing_evt_class,
    input wire [           `JX_NUM_PORTS-1:0] ing_evt_drop,
    input wire [`JX_NUM_PORTS*`JX_DROP_W-1:0] ing_evt_reason,
    // No register counts pruned cells or bad egress cells
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           `JX_NUM_PORTS-1:0] ing_evt_pruned,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [         `JX_NUM_PORTS*2-1:0] xoff,

    // Egress and output events
    input wire [`JX_NUM_PORTS-1:0] eg_evt_valid,
    input wire [`JX_NUM_PORTS-1:0] eg_evt_class,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`JX_NUM_PORTS-1:0] eg_evt_bad,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`JX_NUM_PORTS-1:0] out_evt_kill,
    input wire [`JX_NUM_PORTS-1:0] out_evt_loss,
    input wire [`JX_NUM_PORTS-1:0] out_evt_late,

    // ECC events
    input wire [                `JX_GT_CORR_CHECKS-1:0] gt_corr_hit,
    input wire [              `JX_GT_UNCORR_CHECKS-1:0] gt_uncorr_hit,
    input wire [  `JX_NUM_PORTS*`JX_IB_CORR_CHECKS-1:0] ib_corr_hit,
    input wire [`JX_NUM_PORTS*`JX_IB_UNCORR_CHECKS-1:0] ib_uncorr_hit,
    input wire [ `JX_NUM_PORTS*`JX_IB_FATAL_CHECKS-1:0] ib_fatal_hit,
    input wire [  `JX_NUM_PORTS*`JX_MB_CORR_CHECKS-1:0] mb_corr_hit,
    input wire [`JX_NUM_PORTS*`JX_MB_UNCORR_CHECKS-1:0] mb_uncorr_hit,
    input wire [                     `JX_NUM_PORTS-1:0] mb_fatal,
    input wire [                     `JX_NUM_PORTS-1:0] ob_ecc_corr,
    input wire [                     `JX_NUM_PORTS-1:0] ob_ecc_uncorr,
    input wire [                     `JX_NUM_PORTS-1:0] ob_fatal,
    input wire [                     `JX_NUM_PORTS-1:0] ob_list_broken,

    // Timing and scheduler events
    input wire slot_locked,
    input wire slot_evt_misaligned,
    input wire slot_evt_stretch,
    input wire sel_evt_hold
);

  // ==========================================================================
  // APB domain
  // ==========================================================================
  wire        hs_req;
  wire [15:0] hs_addr;
  wire [31:0] hs_wdata;
  wire        hs_write;
  wire        hs_ack;
  wire [31:0] hs_rdata;
  wire        hs_err;
  wire        hs_core_reset;
  wire        hs_reset_seen;

  jx_ctrl_apb u_apb (
      .pclk         (pclk),
      .prst         (prst),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .hs_core_reset(hs_core_reset),
      .hs_reset_seen(hs_reset_seen),
      .hs_req       (hs_req),
      .hs_addr      (hs_addr),
      .hs_wdata     (hs_wdata),
      .hs_write     (hs_write),
      .hs_ack       (hs_ack),
      .hs_rdata     (hs_rdata),
      .hs_err       (hs_err)
  );

  // ==========================================================================
  // Core domain
  // ==========================================================================
  wire [`JX_NUM_PORTS*`JX_PORT_CNTS*`JX_CNT_W-1:0] cnt_port;
  wire [            `JX_GLOBAL_CNTS*`JX_CNT_W-1:0] cnt_global;
  wire [                                     31:0] ecc_log;
  wire [                                      9:0] int_cause;

  jx_ctrl_regs u_regs (
      .clk                (clk),
      .rst                (rst),
      .hs_req             (hs_req),
      .hs_addr            (hs_addr),
      .hs_wdata           (hs_wdata),
      .hs_write           (hs_write),
      .hs_ack             (hs_ack),
      .hs_rdata           (hs_rdata),
      .hs_err             (hs_err),
      .hs_core_reset      (hs_core_reset),
      .hs_reset_seen      (hs_reset_seen),
      .cfg_port_enable    (cfg_port_enable),
      .cfg_class_map      (cfg_class_map),
      .cfg_port_limit     (cfg_port_limit),
      .cfg_class_limit    (cfg_class_limit),
      .cfg_xoff_on        (cfg_xoff_on),
      .cfg_xoff_off       (cfg_xoff_off),
      .cfg_eg_weight      (cfg_eg_weight),
      .cfg_credit_load    (cfg_credit_load),
      .cfg_credit_value   (cfg_credit_value),
      .cfg_age_enable     (cfg_age_enable),
      .cfg_age_limit      (cfg_age_limit),
      .cfg_hold_limit     (cfg_hold_limit),
      .cfg_cong_shift     (cfg_cong_shift),
      .cfg_out_class_limit(cfg_out_class_limit),
      .cfg_loss_timeout   (cfg_loss_timeout),
      .cfg_lock_req       (cfg_lock_req),
      .cfg_auto_realign   (cfg_auto_realign),
      .cfg_realign_count  (cfg_realign_count),
      .gt_req             (gt_req),
      .gt_write           (gt_write),
      .gt_active          (gt_active),
      .gt_group           (gt_group),
      .gt_wdata           (gt_wdata),
      .gt_ack             (gt_ack),
      .gt_err             (gt_err),
      .gt_rdata           (gt_rdata),
      .gt_commit          (gt_commit),
      .gt_commit_busy     (gt_commit_busy),
      .gt_init_busy       (gt_init_busy),
      .inj_gt_arm         (inj_gt_arm),
      .inj_ib_arm         (inj_ib_arm),
      .inj_mb_arm         (inj_mb_arm),
      .inj_ob_arm         (inj_ob_arm),
      .inj_pattern        (inj_pattern),
      .xoff               (xoff),
      .slot_locked        (slot_locked),
      .cnt_port           (cnt_port),
      .cnt_global         (cnt_global),
      .ecc_log            (ecc_log),
      .int_cause          (int_cause),
      .irq                (irq)
  );

  jx_ctrl_evt u_evt (
      .clk                (clk),
      .rst                (rst),
      .ing_evt_valid      (ing_evt_valid),
      .ing_evt_class      (ing_evt_class),
      .ing_evt_drop       (ing_evt_drop),
      .ing_evt_reason     (ing_evt_reason),
      .eg_evt_valid       (eg_evt_valid),
      .eg_evt_class       (eg_evt_class),
      .out_evt_kill       (out_evt_kill),
      .out_evt_loss       (out_evt_loss),
      .out_evt_late       (out_evt_late),
      .gt_corr_hit        (gt_corr_hit),
      .gt_uncorr_hit      (gt_uncorr_hit),
      .ib_corr_hit        (ib_corr_hit),
      .ib_uncorr_hit      (ib_uncorr_hit),
      .ib_fatal_hit       (ib_fatal_hit),
      .mb_corr_hit        (mb_corr_hit),
      .mb_uncorr_hit      (mb_uncorr_hit),
      .mb_fatal           (mb_fatal),
      .ob_ecc_corr        (ob_ecc_corr),
      .ob_ecc_uncorr      (ob_ecc_uncorr),
      .ob_fatal           (ob_fatal),
      .ob_list_broken     (ob_list_broken),
      .slot_evt_misaligned(slot_evt_misaligned),
      .slot_evt_stretch   (slot_evt_stretch),
      .sel_evt_hold       (sel_evt_hold),
      .cnt_port           (cnt_port),
      .cnt_global         (cnt_global),
      .ecc_log            (ecc_log),
      .int_cause          (int_cause)
  );

endmodule
