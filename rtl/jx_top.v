// ============================================================================
// jx_top.v : Jiuhua-XBAR two-stage multicast cell switch
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_top (
    // Clocks and resets
    input wire clk,
    input wire rst_n,
    input wire pclk,
    input wire presetn,

    // Ingress AXI4-Stream, one per port
    input  wire [`JX_NUM_PORTS*`JX_AXI_W-1:0] s_axis_tdata,
    input  wire [          `JX_NUM_PORTS-1:0] s_axis_tvalid,
    output wire [          `JX_NUM_PORTS-1:0] s_axis_tready,
    input  wire [          `JX_NUM_PORTS-1:0] s_axis_tlast,
    input  wire [          `JX_NUM_PORTS-1:0] s_axis_tuser,

    // Egress AXI4-Stream, one per port
    output wire [`JX_NUM_PORTS*`JX_AXI_W-1:0] m_axis_tdata,
    output wire [          `JX_NUM_PORTS-1:0] m_axis_tvalid,
    input  wire [          `JX_NUM_PORTS-1:0] m_axis_tready,
    output wire [          `JX_NUM_PORTS-1:0] m_axis_tlast,
    output wire [          `JX_NUM_PORTS-1:0] m_axis_tuser,

    // Flow control, bit port * 2 + class
    output wire [`JX_NUM_PORTS*2-1:0] xoff,
    input  wire [`JX_NUM_PORTS*2-1:0] credit_return,

    // Slot sync, asynchronous
    input wire slot_sync,

    // APB slave, pclk domain
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [15:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // Interrupt, core domain
    output wire irq
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer FW = `JX_FCN_W;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer NQ = `JX_NUM_QUEUES;
  localparam integer WW = `JX_WORD_W;
  localparam integer SW = `JX_SEQ_W;
  localparam integer CW = `JX_CELL_W;
  localparam integer STW = `JX_STAMP_W;
  localparam integer AW = `JX_EPOCH_AGE_W;
  localparam integer IB_ARRAYS = `JX_INJ_IB_ARRAYS;
  localparam integer MB_ARRAYS = `JX_INJ_MB_ARRAYS;
  localparam integer OB_ARRAYS = `JX_INJ_OB_ARRAYS;
  localparam integer OB_ARMS = `JX_INJ_OB_ARMS;
  localparam integer PAT_W = `JX_INJ_PATTERN_W;
  localparam integer IB_CORR = `JX_IB_CORR_CHECKS;
  localparam integer IB_UNCORR = `JX_IB_UNCORR_CHECKS;
  localparam integer IB_FATAL = `JX_IB_FATAL_CHECKS;
  localparam integer MB_CORR = `JX_MB_CORR_CHECKS;
  localparam integer MB_UNCORR = `JX_MB_UNCORR_CHECKS;
  localparam integer GT_CORR = `JX_GT_CORR_CHECKS;
  localparam integer GT_UNCORR = `JX_GT_UNCORR_CHECKS;

  // ==========================================================================
  // Resets
  // ==========================================================================
  wire rst;
  wire prst;

  jx_reset_sync u_core_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_sync   (rst)
  );

  jx_reset_sync u_apb_rst_sync (
      .clk        (pclk),
      .rst_n_async(presetn),
      .rst_sync   (prst)
  );

  // --------------------------------------------------------------------------
  // Unit reset stage
  // --------------------------------------------------------------------------
  // Every unit takes rst from a flop of its own, so the release has a full
  // cycle from the synchronizer to this stage. The flops are kept, because
  // synthesis would otherwise merge them into one.
  localparam integer RST_SLOT_TIMER = 0;
  localparam integer RST_CTRL = 1;
  localparam integer RST_GROUP_TABLE = 2;
  localparam integer RST_CONG = 3;
  localparam integer RST_COPY_SEL = 4;
  localparam integer RST_ALLOC = 5;
  localparam integer RST_MATCHER = 6;
  localparam integer RST_INGRESS = 7;
  localparam integer RST_IBM = RST_INGRESS + P;
  localparam integer RST_MID_BUF = RST_IBM + P;
  localparam integer RST_OUTPUT = RST_MID_BUF + P;
  localparam integer RST_EGRESS = RST_OUTPUT + P;
  localparam integer UNIT_RESETS = RST_EGRESS + P;

  reg [UNIT_RESETS-1:0] unit_rst_reg;

  genvar gr;
  generate
    for (gr = 0; gr < UNIT_RESETS; gr = gr + 1) begin : g_unit_rst
      (* keep *)
      always @(posedge clk) unit_rst_reg[gr] <= rst;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // AXI handshake gates
  // --------------------------------------------------------------------------
  // Ready and valid must fall as soon as rst_n asserts, a cycle before the
  // units follow, so they are gated with the synchronizer output. The units
  // are still in reset in the cycle in which the gates open.
  wire [P-1:0] ingress_tready;
  wire [P-1:0] egress_tvalid;
  wire [P-1:0] ingress_tvalid;
  wire [P-1:0] egress_tready;

  assign s_axis_tready  = ingress_tready & ~{P{rst}};
  assign m_axis_tvalid  = egress_tvalid & ~{P{rst}};

  // The units run for one more edge after the pin gates close, so valid and
  // ready into them are gated too, to keep them from taking a beat that the
  // pins did not complete.
  assign ingress_tvalid = s_axis_tvalid & ~{P{rst}};
  assign egress_tready  = m_axis_tready & ~{P{rst}};

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Timing grid, and the grid of the next cycle for the unit phase registers
  wire                        sc_start;
  wire [     `JX_PHASE_W-1:0] sc_phase;
  wire                        sc_second;
  wire                        slot_start;
  wire [  `JX_SC_COUNT_W-1:0] sc_count;
  wire [     `JX_PHASE_W-1:0] sc_phase_next;
  wire                        sc_second_next;
  wire                        slot_locked;
  wire                        slot_evt_misaligned;
  wire                        slot_evt_stretch;

  // Configuration
  wire [               P-1:0] cfg_port_enable;
  wire [             P*8-1:0] cfg_class_map;
  wire [             P*8-1:0] cfg_port_limit;
  wire [            P*16-1:0] cfg_class_limit;
  wire [            P*16-1:0] cfg_xoff_on;
  wire [            P*16-1:0] cfg_xoff_off;
  wire [             P*8-1:0] cfg_eg_weight;
  wire [               P-1:0] cfg_credit_load;
  wire [            P*16-1:0] cfg_credit_value;
  wire                        cfg_age_enable;
  wire [                11:0] cfg_age_limit;
  wire [                11:0] cfg_hold_limit;
  wire [                 2:0] cfg_cong_shift;
  wire [                13:0] cfg_out_class_limit;
  wire [                15:0] cfg_loss_timeout;
  wire                        cfg_lock_req;
  wire                        cfg_auto_realign;
  wire [                 3:0] cfg_realign_count;

  // Group table
  wire [               P-1:0] lk_valid;
  wire [               P-1:0] lk_ready;
  wire [   P*`JX_GROUP_W-1:0] lk_group;
  wire [               P-1:0] lk_rsp_valid;
  wire [             P*P-1:0] lk_rsp_fanout;
  wire [               P-1:0] lk_rsp_uncorr;
  wire                        gt_req;
  wire                        gt_write;
  wire                        gt_active;
  wire [     `JX_GROUP_W-1:0] gt_group;
  wire [               P-1:0] gt_wdata;
  wire                        gt_ack;
  wire                        gt_err;
  wire [               P-1:0] gt_rdata;
  wire                        gt_commit;
  wire                        gt_commit_busy;
  wire                        gt_init_busy;
  wire [         GT_CORR-1:0] gt_corr_hit;
  wire [       GT_UNCORR-1:0] gt_uncorr_hit;

  // Ingress to input buffer
  wire [               P-1:0] ib_free_valid;
  wire [            P*CW-1:0] ib_free_cell;
  wire [               P-1:0] ib_free_take;
  wire [               P-1:0] ibw_valid;
  wire [               P-1:0] ibw_ready;
  wire [            P*CW-1:0] ibw_cell;
  wire [P*`JX_WORD_IDX_W-1:0] ibw_word;
  wire [            P*WW-1:0] ibw_data;
  wire [               P-1:0] ib_enq_valid;
  wire [            P*CW-1:0] ib_enq_cell;
  wire [               P-1:0] ib_enq_class;
  wire [            P*FW-1:0] ib_enq_fcn;
  wire [             P*P-1:0] ib_enq_fanout;
  wire [               P-1:0] ib_ret_valid;
  wire [               P-1:0] ib_ret_class;
  wire [             P*P-1:0] ib_ret_fanout;
  wire [               P-1:0] ib_rel_valid;
  wire [            P*CW-1:0] ib_rel_cell;
  wire [            P*16-1:0] ib_count;
  wire [              NQ-1:0] cong_mask;

  // Input buffer to selector and allocator
  wire [               P-1:0] sel_enq_valid;
  wire [            P*QW-1:0] sel_enq_queue;
  wire [            P*NQ-1:0] queue_aged;
  wire [             P*P-1:0] head_fanout;
  wire [               P-1:0] ib_rd_valid;
  wire [            P*WW-1:0] ib_rd_word;
  wire [               P-1:0] ib_rd_poison;

  // Copy decision
  wire [               P-1:0] dec_valid;
  wire [            P*QW-1:0] dec_queue;
  wire [            P*FW-1:0] dec_offset;
  wire [              PW-1:0] dec_ptr;
  wire [               P-1:0] dec_avail;
  wire [              FW-1:0] dec_total;
  wire                        sel_evt_hold;
  wire [               P-1:0] alloc_unused;

  // Copies into the middle buffers
  wire [               P-1:0] cp_valid;
  wire [            P*PW-1:0] cp_output;
  wire [               P-1:0] cp_class;
  wire [            P*PW-1:0] cp_input;
  wire [            P*SW-1:0] cp_seq;
  wire [               P-1:0] cp_word_valid;
  wire [            P*WW-1:0] cp_word;
  wire [               P-1:0] cp_word_poison;

  // Match
  wire [               P-1:0] gnt_valid;
  wire [            P*PW-1:0] gnt_output;
  wire [               P-1:0] gnt_class;
  wire [               P-1:0] out_valid;
  wire [            P*PW-1:0] out_src;
  wire [               P-1:0] out_class;

  // Delivery
  wire [               P-1:0] dl_valid;
  wire [            P*PW-1:0] dl_input;
  wire [               P-1:0] dl_class;
  wire [            P*SW-1:0] dl_seq;
  wire [               P-1:0] dl_anon;
  wire [               P-1:0] dl_word_valid;
  wire [            P*WW-1:0] dl_word;
  wire [               P-1:0] dl_word_kill;

  // Ordering and credits
  wire [               P-1:0] bc_valid;
  wire [            P*PW-1:0] bc_input;
  wire [               P-1:0] bc_class;
  wire [            P*SW-1:0] bc_expected;
  wire [            P*NQ-1:0] reserve_ok;
  wire [            P*NQ-1:0] head_aged;
  wire [            P*NQ-1:0] head_hold;
  wire [              NQ-1:0] order_hold;
  wire [             P*P-1:0] head_ahead;
  wire [             P*P-1:0] head_known;
  wire [         P*P*STW-1:0] head_stamp;
  wire [          P*P*AW-1:0] head_age;
  wire [         2*P*STW-1:0] out_order_count;
  wire [             2*P-1:0] out_order_tick;
  wire [          NQ*STW-1:0] order_count;
  wire [              NQ-1:0] order_tick;
  wire [               P-1:0] cr_valid;
  wire [               P-1:0] cr_class;

  // Output buffer to egress
  wire [             P*2-1:0] ob_avail;
  wire [               P-1:0] ob_req;
  wire [               P-1:0] ob_req_class;
  wire [               P-1:0] ob_word_valid;
  wire [    P*`JX_DATA_W-1:0] ob_word;
  wire [               P-1:0] ob_word_bad;

  // Events
  wire [               P-1:0] ing_evt_valid;
  wire [               P-1:0] ing_evt_class;
  wire [               P-1:0] ing_evt_drop;
  wire [    P*`JX_DROP_W-1:0] ing_evt_reason;
  wire [               P-1:0] ing_evt_pruned;
  wire [               P-1:0] eg_evt_valid;
  wire [               P-1:0] eg_evt_class;
  wire [               P-1:0] eg_evt_bad;
  wire [               P-1:0] out_evt_kill;
  wire [               P-1:0] out_evt_loss;
  wire [               P-1:0] out_evt_late;
  wire [       P*IB_CORR-1:0] ib_corr_hit;
  wire [     P*IB_UNCORR-1:0] ib_uncorr_hit;
  wire [      P*IB_FATAL-1:0] ib_fatal_hit;
  wire [       P*MB_CORR-1:0] mb_corr_hit;
  wire [     P*MB_UNCORR-1:0] mb_uncorr_hit;
  wire [               P-1:0] mb_fatal;
  wire [               P-1:0] ob_ecc_corr;
  wire [               P-1:0] ob_ecc_uncorr;
  wire [               P-1:0] ob_fatal;
  wire [               P-1:0] ob_list_broken;
  wire [P*`JX_CELL_CNT_W-1:0] mb_occupancy;

  // ECC injection
  wire                        inj_gt_arm;
  wire [     P*IB_ARRAYS-1:0] inj_ib_arm;
  wire [     P*MB_ARRAYS-1:0] inj_mb_arm;
  wire [       P*OB_ARMS-1:0] inj_ob_live_arm;
  wire [     P*OB_ARRAYS-1:0] inj_ob_arm;
  wire [           PAT_W-1:0] inj_pattern;

  // ==========================================================================
  // Slot timing and control
  // ==========================================================================
  jx_slot_timer u_slot_timer (
      .clk              (clk),
      .rst              (unit_rst_reg[RST_SLOT_TIMER]),
      .slot_sync_async  (slot_sync),
      .cfg_lock_req     (cfg_lock_req),
      .cfg_auto_realign (cfg_auto_realign),
      .cfg_realign_count(cfg_realign_count),
      .sc_start         (sc_start),
      .sc_phase         (sc_phase),
      .sc_second        (sc_second),
      .slot_start       (slot_start),
      .sc_count         (sc_count),
      .sc_phase_next    (sc_phase_next),
      .sc_second_next   (sc_second_next),
      .locked           (slot_locked),
      .evt_misaligned   (slot_evt_misaligned),
      .evt_stretch      (slot_evt_stretch)
  );

  jx_ctrl u_ctrl (
      .pclk               (pclk),
      .prst               (prst),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .clk                (clk),
      .rst                (unit_rst_reg[RST_CTRL]),
      .irq                (irq),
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
      .inj_ob_arm         (inj_ob_live_arm),
      .inj_pattern        (inj_pattern),
      .ing_evt_valid      (ing_evt_valid),
      .ing_evt_class      (ing_evt_class),
      .ing_evt_drop       (ing_evt_drop),
      .ing_evt_reason     (ing_evt_reason),
      .ing_evt_pruned     (ing_evt_pruned),
      .xoff               (xoff),
      .eg_evt_valid       (eg_evt_valid),
      .eg_evt_class       (eg_evt_class),
      .eg_evt_bad         (eg_evt_bad),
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
      .slot_locked        (slot_locked),
      .slot_evt_misaligned(slot_evt_misaligned),
      .slot_evt_stretch   (slot_evt_stretch),
      .sel_evt_hold       (sel_evt_hold)
  );

  // ==========================================================================
  // Ingress side
  // ==========================================================================
  jx_group_table u_group_table (
      .clk           (clk),
      .rst           (unit_rst_reg[RST_GROUP_TABLE]),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .lk_valid      (lk_valid),
      .lk_ready      (lk_ready),
      .lk_group      (lk_group),
      .rsp_valid     (lk_rsp_valid),
      .rsp_fanout    (lk_rsp_fanout),
      .rsp_uncorr    (lk_rsp_uncorr),
      .sw_req        (gt_req),
      .sw_write      (gt_write),
      .sw_active     (gt_active),
      .sw_group      (gt_group),
      .sw_wdata      (gt_wdata),
      .sw_ack        (gt_ack),
      .sw_err        (gt_err),
      .sw_rdata      (gt_rdata),
      .sw_commit     (gt_commit),
      .commit_busy   (gt_commit_busy),
      .init_busy     (gt_init_busy),
      .inj_arm       (inj_gt_arm),
      .inj_pattern   (inj_pattern),
      .evt_corr_hit  (gt_corr_hit),
      .evt_uncorr_hit(gt_uncorr_hit)
  );

  jx_cong u_cong (
      .clk           (clk),
      .rst           (unit_rst_reg[RST_CONG]),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .cfg_shift     (cfg_cong_shift),
      .adm_valid     (ib_enq_valid),
      .adm_class     (ib_enq_class),
      .adm_fanout    (ib_enq_fanout),
      .ret_valid     (ib_ret_valid),
      .ret_class     (ib_ret_class),
      .ret_fanout    (ib_ret_fanout),
      .dlv_valid     (out_valid),
      .dlv_class     (out_class),
      .order_hold    (order_hold),
      .cong_mask     (cong_mask)
  );

  genvar gp;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_port

      jx_ingress u_ingress (
          .clk                (clk),
          .rst                (unit_rst_reg[RST_INGRESS+gp]),
          .s_axis_tdata       (s_axis_tdata[gp*`JX_AXI_W+:`JX_AXI_W]),
          .s_axis_tvalid      (ingress_tvalid[gp]),
          .s_axis_tready      (ingress_tready[gp]),
          .s_axis_tlast       (s_axis_tlast[gp]),
          .s_axis_tuser       (s_axis_tuser[gp]),
          .cfg_enable         (cfg_port_enable[gp]),
          .cfg_class_map      (cfg_class_map[gp*8+:8]),
          .cfg_port_limit     (cfg_port_limit[gp*8+:8]),
          .cfg_class_limit    (cfg_class_limit[gp*16+:16]),
          .cfg_xoff_on        (cfg_xoff_on[gp*16+:16]),
          .cfg_xoff_off       (cfg_xoff_off[gp*16+:16]),
          .init_busy          (gt_init_busy),
          .m_lookup_valid     (lk_valid[gp]),
          .m_lookup_ready     (lk_ready[gp]),
          .m_lookup_group     (lk_group[gp*`JX_GROUP_W+:`JX_GROUP_W]),
          .s_lookup_rsp_valid (lk_rsp_valid[gp]),
          .s_lookup_rsp_fanout(lk_rsp_fanout[gp*P+:P]),
          .s_lookup_rsp_uncorr(lk_rsp_uncorr[gp]),
          .cong_mask          (cong_mask),
          .ib_free_valid      (ib_free_valid[gp]),
          .ib_free_cell       (ib_free_cell[gp*CW+:CW]),
          .ib_free_take       (ib_free_take[gp]),
          .m_ibw_valid        (ibw_valid[gp]),
          .m_ibw_ready        (ibw_ready[gp]),
          .m_ibw_cell         (ibw_cell[gp*CW+:CW]),
          .m_ibw_word         (ibw_word[gp*`JX_WORD_IDX_W+:`JX_WORD_IDX_W]),
          .m_ibw_data         (ibw_data[gp*WW+:WW]),
          .ib_enq_valid       (ib_enq_valid[gp]),
          .ib_enq_cell        (ib_enq_cell[gp*CW+:CW]),
          .ib_enq_class       (ib_enq_class[gp]),
          .ib_enq_fcn         (ib_enq_fcn[gp*FW+:FW]),
          .ib_enq_fanout      (ib_enq_fanout[gp*P+:P]),
          .ib_rel_valid       (ib_rel_valid[gp]),
          .ib_rel_cell        (ib_rel_cell[gp*CW+:CW]),
          .ib_count           (ib_count[gp*16+:16]),
          .xoff               (xoff[gp*2+:2]),
          .evt_valid          (ing_evt_valid[gp]),
          .evt_class          (ing_evt_class[gp]),
          .evt_drop           (ing_evt_drop[gp]),
          .evt_reason         (ing_evt_reason[gp*`JX_DROP_W+:`JX_DROP_W]),
          .evt_pruned         (ing_evt_pruned[gp])
      );

      jx_ibm u_ibm (
          .clk           (clk),
          .rst           (unit_rst_reg[RST_IBM+gp]),
          .sc_phase_next (sc_phase_next),
          .sc_second_next(sc_second_next),
          .sc_count      (sc_count),
          .cfg_age_limit (cfg_age_limit),
          .free_valid    (ib_free_valid[gp]),
          .free_cell     (ib_free_cell[gp*CW+:CW]),
          .free_take     (ib_free_take[gp]),
          .s_ibw_valid   (ibw_valid[gp]),
          .s_ibw_ready   (ibw_ready[gp]),
          .s_ibw_cell    (ibw_cell[gp*CW+:CW]),
          .s_ibw_word    (ibw_word[gp*`JX_WORD_IDX_W+:`JX_WORD_IDX_W]),
          .s_ibw_data    (ibw_data[gp*WW+:WW]),
          .enq_valid     (ib_enq_valid[gp]),
          .enq_cell      (ib_enq_cell[gp*CW+:CW]),
          .enq_class     (ib_enq_class[gp]),
          .enq_fcn       (ib_enq_fcn[gp*FW+:FW]),
          .enq_fanout    (ib_enq_fanout[gp*P+:P]),
          .rel_valid     (ib_rel_valid[gp]),
          .rel_cell      (ib_rel_cell[gp*CW+:CW]),
          .count         (ib_count[gp*16+:16]),
          .sel_enq_valid (sel_enq_valid[gp]),
          .sel_enq_queue (sel_enq_queue[gp*QW+:QW]),
          .queue_aged    (queue_aged[gp*NQ+:NQ]),
          .dq_valid      (dec_valid[gp]),
          .dq_queue      (dec_queue[gp*QW+:QW]),
          .head_fanout   (head_fanout[gp*P+:P]),
          .ret_valid     (ib_ret_valid[gp]),
          .ret_class     (ib_ret_class[gp]),
          .ret_fanout    (ib_ret_fanout[gp*P+:P]),
          .rd_word_valid (ib_rd_valid[gp]),
          .rd_word       (ib_rd_word[gp*WW+:WW]),
          .rd_word_poison(ib_rd_poison[gp]),
          .inj_arm       (inj_ib_arm[gp*IB_ARRAYS+:IB_ARRAYS]),
          .inj_pattern   (inj_pattern),
          .evt_corr_hit  (ib_corr_hit[gp*IB_CORR+:IB_CORR]),
          .evt_uncorr_hit(ib_uncorr_hit[gp*IB_UNCORR+:IB_UNCORR]),
          .evt_fatal_hit (ib_fatal_hit[gp*IB_FATAL+:IB_FATAL])
      );

    end
  endgenerate

  // ==========================================================================
  // Copy stage
  // ==========================================================================
  jx_copy_sel u_copy_sel (
      .clk           (clk),
      .rst           (unit_rst_reg[RST_COPY_SEL]),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .cfg_age_enable(cfg_age_enable),
      .cfg_hold_limit(cfg_hold_limit),
      .enq_valid     (sel_enq_valid),
      .enq_queue     (sel_enq_queue),
      .queue_aged    (queue_aged),
      .mb_release    (gnt_valid),
      .alloc_unused  (alloc_unused),
      .dec_valid     (dec_valid),
      .dec_queue     (dec_queue),
      .dec_offset    (dec_offset),
      .dec_ptr       (dec_ptr),
      .dec_avail     (dec_avail),
      .dec_total     (dec_total),
      .evt_hold      (sel_evt_hold)
  );

  jx_alloc u_alloc (
      .clk           (clk),
      .rst           (unit_rst_reg[RST_ALLOC]),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .dec_valid     (dec_valid),
      .dec_queue     (dec_queue),
      .dec_offset    (dec_offset),
      .dec_ptr       (dec_ptr),
      .dec_avail     (dec_avail),
      .dec_total     (dec_total),
      .head_fanout   (head_fanout),
      .ib_word_valid (ib_rd_valid),
      .ib_word       (ib_rd_word),
      .ib_word_poison(ib_rd_poison),
      .cp_valid      (cp_valid),
      .cp_output     (cp_output),
      .cp_class      (cp_class),
      .cp_input      (cp_input),
      .cp_seq        (cp_seq),
      .cp_word_valid (cp_word_valid),
      .cp_word       (cp_word),
      .cp_word_poison(cp_word_poison),
      .alloc_unused  (alloc_unused)
  );

  // ==========================================================================
  // Stage two
  // ==========================================================================
  jx_matcher u_matcher (
      .clk            (clk),
      .rst            (unit_rst_reg[RST_MATCHER]),
      .sc_phase_next  (sc_phase_next),
      .sc_second_next (sc_second_next),
      .cfg_class_limit(cfg_out_class_limit),
      .cp_valid       (cp_valid),
      .cp_output      (cp_output),
      .cp_class       (cp_class),
      .reserve_ok     (reserve_ok),
      .head_aged      (head_aged),
      .cr_valid       (cr_valid),
      .cr_class       (cr_class),
      .gnt_valid      (gnt_valid),
      .gnt_output     (gnt_output),
      .gnt_class      (gnt_class),
      .out_valid      (out_valid),
      .out_src        (out_src),
      .out_class      (out_class)
  );

  genvar gm;
  generate
    for (gm = 0; gm < P; gm = gm + 1) begin : g_mid
      jx_mid_buf u_mid_buf (
          .clk           (clk),
          .rst           (unit_rst_reg[RST_MID_BUF+gm]),
          .sc_phase_next (sc_phase_next),
          .sc_second_next(sc_second_next),
          .cp_valid      (cp_valid[gm]),
          .cp_output     (cp_output[gm*PW+:PW]),
          .cp_class      (cp_class[gm]),
          .cp_input      (cp_input[gm*PW+:PW]),
          .cp_seq        (cp_seq[gm*SW+:SW]),
          .cp_word_valid (cp_word_valid[gm]),
          .cp_word       (cp_word[gm*WW+:WW]),
          .cp_word_poison(cp_word_poison[gm]),
          .gnt_valid     (gnt_valid[gm]),
          .gnt_output    (gnt_output[gm*PW+:PW]),
          .gnt_class     (gnt_class[gm]),
          .dl_valid      (dl_valid[gm]),
          .dl_input      (dl_input[gm*PW+:PW]),
          .dl_class      (dl_class[gm]),
          .dl_seq        (dl_seq[gm*SW+:SW]),
          .dl_anon       (dl_anon[gm]),
          .dl_word_valid (dl_word_valid[gm]),
          .dl_word       (dl_word[gm*WW+:WW]),
          .dl_word_kill  (dl_word_kill[gm]),
          .bc_valid      (bc_valid),
          .bc_input      (bc_input),
          .bc_class      (bc_class),
          .bc_expected   (bc_expected),
          .reserve_ok    (reserve_ok[gm*NQ+:NQ]),
          .head_aged     (head_aged[gm*NQ+:NQ]),
          .head_hold     (head_hold[gm*NQ+:NQ]),
          .head_ahead    (head_ahead[gm*P+:P]),
          .head_known    (head_known[gm*P+:P]),
          .head_stamp    (head_stamp[gm*P*STW+:P*STW]),
          .head_age      (head_age[gm*P*AW+:P*AW]),
          .order_count   (order_count),
          .order_tick    (order_tick),
          .occupancy     (mb_occupancy[gm*`JX_CELL_CNT_W+:`JX_CELL_CNT_W]),
          .inj_arm       (inj_mb_arm[gm*MB_ARRAYS+:MB_ARRAYS]),
          .inj_pattern   (inj_pattern),
          .evt_corr_hit  (mb_corr_hit[gm*MB_CORR+:MB_CORR]),
          .evt_uncorr_hit(mb_uncorr_hit[gm*MB_UNCORR+:MB_UNCORR]),
          .evt_fatal     (mb_fatal[gm])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Head reports and copy writes gathered per output
  // --------------------------------------------------------------------------
  reg     [    P*P-1:0] head_ahead_out;
  reg     [    P*P-1:0] head_known_out;
  reg     [P*P*STW-1:0] head_stamp_out;
  reg     [ P*P*AW-1:0] head_age_out;
  reg     [    P*P-1:0] cp_here;
  integer               mi;
  integer               oi;
  always @* begin
    for (mi = 0; mi < P; mi = mi + 1) begin
      for (oi = 0; oi < P; oi = oi + 1) begin
        head_ahead_out[oi*P+mi] = head_ahead[mi*P+oi];
        head_known_out[oi*P+mi] = head_known[mi*P+oi];
        head_stamp_out[(oi*P+mi)*STW+:STW] = head_stamp[(mi*P+oi)*STW+:STW];
        head_age_out[(oi*P+mi)*AW+:AW] = head_age[(mi*P+oi)*AW+:AW];
        cp_here[oi*P+mi] = cp_valid[mi] && (cp_output[mi*PW+:PW] == oi[PW-1:0]);
      end
    end
  end

  // Order hold of every (output, class) over the buffers
  genvar gh, gb;
  generate
    for (gh = 0; gh < NQ; gh = gh + 1) begin : g_hold
      wire [P-1:0] hold_at;
      for (gb = 0; gb < P; gb = gb + 1) begin : g_buffer
        assign hold_at[gb] = head_hold[gb*NQ+gh];
      end
      assign order_hold[gh] = |hold_at;
    end
  endgenerate

  // Class counts and ticks of the outputs, indexed class * P + output
  genvar gc;
  generate
    for (gc = 0; gc < NQ; gc = gc + 1) begin : g_order
      localparam integer ORDER_OUT = gc % P;
      localparam integer ORDER_CLASS = gc / P;

      assign order_count[gc*STW+:STW] = out_order_count[(ORDER_OUT*2+ORDER_CLASS)*STW+:STW];
      assign order_tick[gc] = out_order_tick[ORDER_OUT*2+ORDER_CLASS];
    end
  endgenerate

  // ==========================================================================
  // Output side
  // ==========================================================================
  genvar go;
  generate
    for (go = 0; go < P; go = go + 1) begin : g_out
      // Arm 1 (the descriptor array) does not exist in an output buffer
      assign inj_ob_arm[go*OB_ARRAYS+:OB_ARRAYS] = {
        inj_ob_live_arm[go*OB_ARMS+2],
        inj_ob_live_arm[go*OB_ARMS+1],
        1'b0,
        inj_ob_live_arm[go*OB_ARMS]
      };

      jx_output u_output (
          .clk             (clk),
          .rst             (unit_rst_reg[RST_OUTPUT+go]),
          .sc_phase_next   (sc_phase_next),
          .sc_second_next  (sc_second_next),
          .cfg_loss_timeout(cfg_loss_timeout),
          .in_valid        (out_valid[go]),
          .in_src          (out_src[go*PW+:PW]),
          .in_class        (out_class[go]),
          .mb_dl_valid     (dl_valid),
          .mb_dl_input     (dl_input),
          .mb_dl_class     (dl_class),
          .mb_dl_seq       (dl_seq),
          .mb_dl_anon      (dl_anon),
          .mb_dl_word_valid(dl_word_valid),
          .mb_dl_word      (dl_word),
          .mb_dl_word_kill (dl_word_kill),
          .bc_valid        (bc_valid[go]),
          .bc_input        (bc_input[go*PW+:PW]),
          .bc_class        (bc_class[go]),
          .bc_expected     (bc_expected[go*SW+:SW]),
          .mb_cp_valid     (cp_here[go*P+:P]),
          .mb_cp_class     (cp_class),
          .head_ahead      (head_ahead_out[go*P+:P]),
          .head_known      (head_known_out[go*P+:P]),
          .head_stamp      (head_stamp_out[go*P*STW+:P*STW]),
          .head_age        (head_age_out[go*P*AW+:P*AW]),
          .order_count     (out_order_count[go*2*STW+:2*STW]),
          .order_tick      (out_order_tick[go*2+:2]),
          .cr_valid        (cr_valid[go]),
          .cr_class        (cr_class[go]),
          .eg_avail        (ob_avail[go*2+:2]),
          .eg_req          (ob_req[go]),
          .eg_req_class    (ob_req_class[go]),
          .eg_word_valid   (ob_word_valid[go]),
          .eg_word         (ob_word[go*`JX_DATA_W+:`JX_DATA_W]),
          .eg_word_bad     (ob_word_bad[go]),
          .inj_arm         (inj_ob_arm[go*OB_ARRAYS+:OB_ARRAYS]),
          .inj_pattern     (inj_pattern),
          .evt_kill        (out_evt_kill[go]),
          .evt_loss        (out_evt_loss[go]),
          .evt_late        (out_evt_late[go]),
          .evt_ecc_corr    (ob_ecc_corr[go]),
          .evt_ecc_uncorr  (ob_ecc_uncorr[go]),
          .evt_fatal       (ob_fatal[go]),
          .evt_list_broken (ob_list_broken[go])
      );

      jx_egress u_egress (
          .clk             (clk),
          .rst             (unit_rst_reg[RST_EGRESS+go]),
          .sc_phase_next   (sc_phase_next),
          .sc_second_next  (sc_second_next),
          .cfg_weight      (cfg_eg_weight[go*8+:8]),
          .cfg_credit_load (cfg_credit_load[go]),
          .cfg_credit_value(cfg_credit_value[go*16+:16]),
          .ob_avail        (ob_avail[go*2+:2]),
          .ob_req          (ob_req[go]),
          .ob_req_class    (ob_req_class[go]),
          .ob_word_valid   (ob_word_valid[go]),
          .ob_word         (ob_word[go*`JX_DATA_W+:`JX_DATA_W]),
          .ob_word_bad     (ob_word_bad[go]),
          .m_axis_tdata    (m_axis_tdata[go*`JX_AXI_W+:`JX_AXI_W]),
          .m_axis_tvalid   (egress_tvalid[go]),
          .m_axis_tready   (egress_tready[go]),
          .m_axis_tlast    (m_axis_tlast[go]),
          .m_axis_tuser    (m_axis_tuser[go]),
          .credit_return   (credit_return[go*2+:2]),
          .evt_valid       (eg_evt_valid[go]),
          .evt_class       (eg_evt_class[go]),
          .evt_bad         (eg_evt_bad[go])
      );

    end
  endgenerate

endmodule
