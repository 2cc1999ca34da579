// ============================================================================
// jx_ctrl_sva.sv : APB, clock-crossing handshake and pulse checks
// ============================================================================

`include "jx_defs.vh"

module jx_ctrl_sva (
    // APB
    input wire        pclk,
    input wire        prst,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,

    // Core
    input wire clk,
    input wire rst,

    // Pulses and group table access
    input wire [`JX_NUM_PORTS-1:0] cfg_credit_load,
    input wire                     cfg_lock_req,
    input wire                     gt_req,
    input wire                     gt_write,
    input wire                     gt_active,
    input wire [  `JX_GROUP_W-1:0] gt_group,
    input wire [`JX_NUM_PORTS-1:0] gt_wdata,
    input wire                     gt_ack,
    input wire                     gt_commit,

    // ECC injection arms
    input wire                                       inj_gt_arm,
    input wire [`JX_NUM_PORTS*`JX_INJ_IB_ARRAYS-1:0] inj_ib_arm,
    input wire [`JX_NUM_PORTS*`JX_INJ_MB_ARRAYS-1:0] inj_mb_arm,
    input wire [  `JX_NUM_PORTS*`JX_INJ_OB_ARMS-1:0] inj_ob_arm,
    input wire [              `JX_INJ_PATTERN_W-1:0] inj_pattern,

    // Internal handshake
    input wire                     hs_req,
    input wire [             15:0] hs_addr,
    input wire [             31:0] hs_wdata,
    input wire                     hs_write,
    input wire                     hs_ack,
    input wire [             31:0] hs_rdata,
    input wire                     hs_err,
    input wire                     ack_seen,
    input wire                     core_rst_seen,
    input wire                     req_seen,
    input wire                     core_start,
    input wire                     core_in_reset,
    input wire                     reset_level,
    input wire                     echo_seen,
    input wire                     do_write,
    input wire [`JX_NUM_PORTS-1:0] port_sel,
    input wire [             15:0] offset_sel,

    // ECC events and totals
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
    input wire [                                  31:0] cnt_ecc_corr,
    input wire [                                  31:0] cnt_ecc_uncorr
);

  localparam integer R_EG_CREDIT = 4;
  localparam integer P = `JX_NUM_PORTS;
  localparam integer ECC_LAG = 3;

  // ==========================================================================
  // APB protocol
  // ==========================================================================
  a_enable_follows_setup :
  assert property (@(posedge pclk) disable iff (prst) psel && !penable |=> psel && penable);

  a_master_holds :
  assert property (@(posedge pclk) disable iff (prst)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (prst) pready |-> psel && penable);

  a_ready_one_cycle :
  assert property (@(posedge pclk) disable iff (prst) pready |=> !pready);

  a_slverr_with_ready :
  assert property (@(posedge pclk) disable iff (prst) pslverr |-> pready);

  a_rdata_zero_idle :
  assert property (@(posedge pclk) disable iff (prst) !pready |-> prdata == 32'd0);

  // Core in reset: no wait state
  a_core_reset_at_once :
  assert property (@(posedge pclk) disable iff (prst)
      psel && !penable && core_rst_seen |=> pready && pslverr);

  // ==========================================================================
  // Handshake
  // ==========================================================================
  a_req_rises_idle :
  assert property (@(posedge pclk) disable iff (prst) $rose(
      hs_req
  ) |-> $past(
      !ack_seen && !core_rst_seen
  ));

  a_req_falls_acked :
  assert property (@(posedge pclk) disable iff (prst) $fell(
      hs_req
  ) |-> $past(
      ack_seen || core_rst_seen
  ));

  // Request word held while the request is up, through an APB reset too
  a_req_word_held :
  assert property (@(posedge pclk) hs_req && $past(
      hs_req
  ) |-> $stable(
      {hs_addr, hs_wdata, hs_write}
  ));

  a_ack_rises_req :
  assert property (@(posedge clk) disable iff (rst) $rose(hs_ack) |-> $past(req_seen));

  a_ack_falls_idle :
  assert property (@(posedge clk) disable iff (rst) $fell(hs_ack) |-> $past(!req_seen));

  // Response held from the acknowledge until the request falls, across a
  // core reset as well, because the APB side can take it at any edge between
  logic ack_past;
  logic rsp_open;

  always_ff @(posedge clk) begin
    ack_past <= hs_ack;
    rsp_open <= (hs_ack && !ack_past && !rst) || (rsp_open && hs_req);
  end

  a_rsp_held :
  assert property (@(posedge clk) rsp_open |-> $stable(hs_rdata) && $stable(hs_err));

  // A request from before a core reset is never taken after it
  a_no_start_in_reset :
  assert property (@(posedge clk) disable iff (rst) core_in_reset |-> !core_start);

  a_apb_sees_reset :
  assert property (@(posedge clk) rst |=> core_in_reset);

  // Four-phase reset handshake, one per core reset
  a_level_rises_echo_low :
  assert property (@(posedge clk) $rose(reset_level) |-> $past(!echo_seen));

  a_level_falls_echo_high :
  assert property (@(posedge clk) $fell(reset_level) |-> $past(echo_seen && !rst));

  a_level_in_reset :
  assert property (@(posedge clk) reset_level |-> core_in_reset);

  a_reset_ends_with_level :
  assert property (@(posedge clk) $fell(core_in_reset) |-> $fell(reset_level));

  // ==========================================================================
  // Group table access
  // ==========================================================================
  a_gt_req_held :
  assert property (@(posedge clk) disable iff (rst) gt_req && !gt_ack |=> gt_req && $stable(
      gt_write
  ) && $stable(
      gt_active
  ) && $stable(
      gt_group
  ) && $stable(
      gt_wdata
  ));

  a_gt_req_drops :
  assert property (@(posedge clk) disable iff (rst) gt_req && gt_ack |=> !gt_req);

  a_gt_ack_req :
  assert property (@(posedge clk) disable iff (rst) gt_ack |-> gt_req);

  // ==========================================================================
  // Pulses
  // ==========================================================================
  a_credit_load_per_write :
  assert property (@(posedge clk) disable iff (rst) cfg_credit_load == $past(
      do_write && offset_sel[R_EG_CREDIT] ? port_sel : '0
  ));

  a_credit_load_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(cfg_credit_load));

  a_lock_req_pulse :
  assert property (@(posedge clk) disable iff (rst) cfg_lock_req |=> !cfg_lock_req);

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (rst) gt_commit |=> !gt_commit);

  a_inject_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {inj_gt_arm, inj_ib_arm, inj_mb_arm, inj_ob_arm}
  ));

  a_inject_pulse :
  assert property (@(posedge clk) disable iff (rst)
      (|{inj_gt_arm, inj_ib_arm, inj_mb_arm, inj_ob_arm}) |=>
      !(|{inj_gt_arm, inj_ib_arm, inj_mb_arm, inj_ob_arm}));

  a_inject_pattern :
  assert property (@(posedge clk) disable iff (rst)
      (|{inj_gt_arm, inj_ib_arm, inj_mb_arm, inj_ob_arm}) |-> inj_pattern != '0);

  // ==========================================================================
  // ECC totals
  // ==========================================================================
  // Each reported error steps its counter once, after the lag of the
  // counters. Every flag of the group table and the input and middle buffers
  // is one error. An output buffer reports an uncorrectable list entry on
  // its uncorrectable and fatal pulses, which is one error, and a broken list
  // on a flag of its own.
  int corr_errors;
  int bad_errors;

  always_comb begin
    corr_errors = $countones(gt_corr_hit) + $countones(ib_corr_hit) + $countones(mb_corr_hit) +
        $countones(ob_ecc_corr);
    bad_errors = $countones(gt_uncorr_hit) + $countones(ib_uncorr_hit) + $countones(ib_fatal_hit) +
        $countones(mb_uncorr_hit) + $countones(mb_fatal) + $countones(ob_ecc_uncorr) +
        $countones(ob_list_broken);
  end

  a_ecc_corr_total :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      rst, 2
  ) && !$past(
      rst, ECC_LAG
  ) |-> cnt_ecc_corr - $past(
      cnt_ecc_corr
  ) == 32'($past(
      corr_errors, ECC_LAG
  )));

  a_ecc_uncorr_total :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      rst, 2
  ) && !$past(
      rst, ECC_LAG
  ) |-> cnt_ecc_uncorr - $past(
      cnt_ecc_uncorr
  ) == 32'($past(
      bad_errors, ECC_LAG
  )));

endmodule

bind jx_ctrl jx_ctrl_sva u_sva (
    .pclk           (pclk),
    .prst           (prst),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .clk            (clk),
    .rst            (rst),
    .cfg_credit_load(cfg_credit_load),
    .cfg_lock_req   (cfg_lock_req),
    .gt_req         (gt_req),
    .gt_write       (gt_write),
    .gt_active      (gt_active),
    .gt_group       (gt_group),
    .gt_wdata       (gt_wdata),
    .gt_ack         (gt_ack),
    .gt_commit      (gt_commit),
    .inj_gt_arm     (inj_gt_arm),
    .inj_ib_arm     (inj_ib_arm),
    .inj_mb_arm     (inj_mb_arm),
    .inj_ob_arm     (inj_ob_arm),
    .inj_pattern    (inj_pattern),
    .hs_req         (hs_req),
    .hs_addr        (hs_addr),
    .hs_wdata       (hs_wdata),
    .hs_write       (hs_write),
    .hs_ack         (hs_ack),
    .hs_rdata       (hs_rdata),
    .hs_err         (hs_err),
    .ack_seen       (u_apb.ack_seen),
    .core_rst_seen  (u_apb.core_rst_seen),
    .req_seen       (u_regs.req_seen),
    .core_start     (u_regs.start),
    .core_in_reset  (u_regs.in_reset_reg),
    .reset_level    (u_regs.level_reg),
    .echo_seen      (u_regs.echo_seen),
    .do_write       (u_regs.do_write),
    .port_sel       (u_regs.port_sel_reg),
    .offset_sel     (u_regs.offset_sel_reg),
    .gt_corr_hit    (gt_corr_hit),
    .gt_uncorr_hit  (gt_uncorr_hit),
    .ib_corr_hit    (ib_corr_hit),
    .ib_uncorr_hit  (ib_uncorr_hit),
    .ib_fatal_hit   (ib_fatal_hit),
    .mb_corr_hit    (mb_corr_hit),
    .mb_uncorr_hit  (mb_uncorr_hit),
    .mb_fatal       (mb_fatal),
    .ob_ecc_corr    (ob_ecc_corr),
    .ob_ecc_uncorr  (ob_ecc_uncorr),
    .ob_fatal       (ob_fatal),
    .ob_list_broken (ob_list_broken),
    .cnt_ecc_corr   (u_evt.global_cnt_reg[3*32+:32]),
    .cnt_ecc_uncorr (u_evt.global_cnt_reg[4*32+:32])
);
