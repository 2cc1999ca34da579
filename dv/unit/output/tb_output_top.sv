// ============================================================================
// tb_output_top.sv : output unit wrapper with middle-buffer word encoders
// ============================================================================

`include "jx_defs.vh"

module tb_output_top (
    input  wire                                clk,
    input  wire                                rst,
    input  wire [             `JX_PHASE_W-1:0] sc_phase_next,
    input  wire                                sc_second_next,
    input  wire [                        15:0] cfg_loss_timeout,
    input  wire                                in_valid,
    input  wire [              `JX_PORT_W-1:0] in_src,
    input  wire                                in_class,
    input  wire [           `JX_NUM_PORTS-1:0] mb_dl_valid,
    input  wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] mb_dl_input,
    input  wire [           `JX_NUM_PORTS-1:0] mb_dl_class,
    input  wire [ `JX_NUM_PORTS*`JX_SEQ_W-1:0] mb_dl_seq,
    input  wire [           `JX_NUM_PORTS-1:0] mb_dl_anon,
    input  wire [           `JX_NUM_PORTS-1:0] mb_dl_word_valid,
    input  wire [`JX_NUM_PORTS*`JX_DATA_W-1:0] mb_dl_data,
    input  wire [           `JX_NUM_PORTS-1:0] mb_dl_word_kill,
    output wire                                bc_valid,
    output wire [              `JX_PORT_W-1:0] bc_input,
    output wire                                bc_class,
    output wire [               `JX_SEQ_W-1:0] bc_expected,
    input  wire [           `JX_NUM_PORTS-1:0] mb_cp_valid,
    input  wire [           `JX_NUM_PORTS-1:0] mb_cp_class,
    input  wire [           `JX_NUM_PORTS-1:0] head_ahead,
    input  wire [           `JX_NUM_PORTS-1:0] head_known,
    input  wire [`JX_NUM_PORTS*`JX_STAMP_W-1:0] head_stamp,
    input  wire [`JX_NUM_PORTS*`JX_EPOCH_AGE_W-1:0] head_age,
    output wire [           2*`JX_STAMP_W-1:0] order_count,
    output wire [                         1:0] order_tick,
    output wire                                cr_valid,
    output wire                                cr_class,
    output wire [                         1:0] eg_avail,
    input  wire                                eg_req,
    input  wire                                eg_req_class,
    output wire                                eg_word_valid,
    output wire [              `JX_DATA_W-1:0] eg_word,
    output wire                                eg_word_bad,
    input  wire [       `JX_INJ_OB_ARRAYS-1:0] inj_arm,
    input  wire [       `JX_INJ_PATTERN_W-1:0] inj_pattern,
    output wire                                evt_kill,
    output wire                                evt_loss,
    output wire                                evt_late,
    output wire                                evt_ecc_corr,
    output wire                                evt_ecc_uncorr,
    output wire                                evt_fatal,
    output wire                                evt_list_broken
);

  localparam integer P = `JX_NUM_PORTS;

  wire [P*`JX_WORD_W-1:0] mb_dl_word;

  genvar gm;
  generate
    for (gm = 0; gm < P; gm = gm + 1) begin : g_enc
      jx_word_enc u_enc (
          .data_in (mb_dl_data[gm*`JX_DATA_W+:`JX_DATA_W]),
          .word_out(mb_dl_word[gm*`JX_WORD_W+:`JX_WORD_W])
      );
    end
  endgenerate

  jx_output u_dut (
      .clk             (clk),
      .rst             (rst),
      .sc_phase_next   (sc_phase_next),
      .sc_second_next  (sc_second_next),
      .cfg_loss_timeout(cfg_loss_timeout),
      .in_valid        (in_valid),
      .in_src          (in_src),
      .in_class        (in_class),
      .mb_dl_valid     (mb_dl_valid),
      .mb_dl_input     (mb_dl_input),
      .mb_dl_class     (mb_dl_class),
      .mb_dl_seq       (mb_dl_seq),
      .mb_dl_anon      (mb_dl_anon),
      .mb_dl_word_valid(mb_dl_word_valid),
      .mb_dl_word      (mb_dl_word),
      .mb_dl_word_kill (mb_dl_word_kill),
      .bc_valid        (bc_valid),
      .bc_input        (bc_input),
      .bc_class        (bc_class),
      .bc_expected     (bc_expected),
      .mb_cp_valid     (mb_cp_valid),
      .mb_cp_class     (mb_cp_class),
      .head_ahead      (head_ahead),
      .head_known      (head_known),
      .head_stamp      (head_stamp),
      .head_age        (head_age),
      .order_count     (order_count),
      .order_tick      (order_tick),
      .cr_valid        (cr_valid),
      .cr_class        (cr_class),
      .eg_avail        (eg_avail),
      .eg_req          (eg_req),
      .eg_req_class    (eg_req_class),
      .eg_word_valid   (eg_word_valid),
      .eg_word         (eg_word),
      .eg_word_bad     (eg_word_bad),
      .inj_arm         (inj_arm),
      .inj_pattern     (inj_pattern),
      .evt_kill        (evt_kill),
      .evt_loss        (evt_loss),
      .evt_late        (evt_late),
      .evt_ecc_corr    (evt_ecc_corr),
      .evt_ecc_uncorr  (evt_ecc_uncorr),
      .evt_fatal       (evt_fatal),
      .evt_list_broken (evt_list_broken)
  );

endmodule
