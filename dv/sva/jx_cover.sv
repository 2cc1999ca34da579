// ============================================================================
// jx_cover.sv : test plan cover points bound to the units
// ============================================================================

`include "jx_defs.vh"

// ============================================================================
// Copy selector
// ============================================================================
module jx_cover_copy_sel (
    input wire                                    clk,
    input wire                                    rst,
    input wire                                    sc_start,
    input wire [               `JX_NUM_PORTS-1:0] dec_valid,
    input wire [   `JX_NUM_PORTS*`JX_QUEUE_W-1:0] dec_queue,
    input wire [     `JX_NUM_PORTS*`JX_FCN_W-1:0] dec_offset,
    input wire [                  `JX_PORT_W-1:0] dec_ptr,
    input wire [               `JX_NUM_PORTS-1:0] dec_avail,
    input wire [                   `JX_FCN_W-1:0] dec_total,
    input wire [`JX_NUM_PORTS*`JX_CELL_CNT_W-1:0] mb_count,
    input wire                                    evt_hold
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer FW = `JX_FCN_W;
  localparam integer CNT_W = `JX_CELL_CNT_W;

  // Reserved buffers before the wrap, and the cells that straddle it
  logic [FW-1:0] before_wrap;
  logic          straddle;
  logic          bcast;
  logic [FW-1:0] unicast;
  logic [FW-1:0] fcn;
  logic [FW-1:0] offset;
  logic          count_126;
  logic          count_127;

  always_comb begin
    count_126 = 1'b0;
    count_127 = 1'b0;
    for (int m = 0; m < P; m++) begin
      if (mb_count[m*CNT_W+:CNT_W] == 126) count_126 = 1'b1;
      if (mb_count[m*CNT_W+:CNT_W] == 127) count_127 = 1'b1;
    end
    before_wrap = '0;
    for (int m = 0; m < P; m++) if (m >= dec_ptr && dec_avail[m]) before_wrap = before_wrap + 1'b1;
    straddle = 1'b0;
    bcast    = 1'b0;
    unicast  = '0;
    for (int i = 0; i < P; i++) begin
      fcn    = {1'b0, dec_queue[i*QW+:PW]} + 1'b1;
      offset = dec_offset[i*FW+:FW];
      if (dec_valid[i]) begin
        if (offset < before_wrap && offset + fcn > before_wrap) straddle = 1'b1;
        if (fcn == P[FW-1:0]) bcast = 1'b1;
        if (fcn == 1) unicast = unicast + 1'b1;
      end
    end
  end

  // Previous decision
  logic          prev_bcast_reg;
  logic [FW-1:0] prev_unicast_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      prev_bcast_reg   <= 1'b0;
      prev_unicast_reg <= '0;
    end else if (sc_start) begin
      prev_bcast_reg   <= bcast;
      prev_unicast_reg <= unicast;
    end
  end

  cp_ptr_wrap_mid_cell :
  cover property (@(posedge clk) disable iff (rst) sc_start && straddle);

  cp_bcast_beside_unicast :
  cover property (@(posedge clk) disable iff (rst)
      sc_start && ((prev_bcast_reg && unicast != 0) || (bcast && prev_unicast_reg != 0)));

  cp_bcast_beside_15_unicast :
  cover property (@(posedge clk) disable iff (rst)
      sc_start && ((prev_bcast_reg && unicast >= P - 1) || (bcast && prev_unicast_reg >= P - 1)));

  cp_sixteen_copies :
  cover property (@(posedge clk) disable iff (rst) sc_start && dec_total == P[FW-1:0]);

  cp_age_hold :
  cover property (@(posedge clk) disable iff (rst) evt_hold);

  // Counts as the selector sees them, reservations included
  cp_sel_mb_126 :
  cover property (@(posedge clk) disable iff (rst) sc_start && count_126);

  cp_sel_mb_127 :
  cover property (@(posedge clk) disable iff (rst) sc_start && count_127);

endmodule

bind jx_copy_sel jx_cover_copy_sel u_cover (
    .clk       (clk),
    .rst       (rst),
    .sc_start  (sc_start),
    .dec_valid (dec_valid),
    .dec_queue (dec_queue),
    .dec_offset(dec_offset),
    .dec_ptr   (dec_ptr),
    .dec_avail (dec_avail),
    .dec_total (dec_total),
    .mb_count  (mbcnt_reg),
    .evt_hold  (evt_hold)
);

// ============================================================================
// Middle buffer
// ============================================================================
module jx_cover_mid_buf (
    input wire                      clk,
    input wire                      rst,
    input wire [`JX_CELL_CNT_W-1:0] occupancy
);

  cp_mb_126_cells :
  cover property (@(posedge clk) disable iff (rst) occupancy == 126);

  cp_mb_127_cells :
  cover property (@(posedge clk) disable iff (rst) occupancy == 127);

endmodule

bind jx_mid_buf jx_cover_mid_buf u_cover (
    .clk      (clk),
    .rst      (rst),
    .occupancy(occupancy)
);

// ============================================================================
// Matcher
// ============================================================================
module jx_cover_matcher (
    input wire                                clk,
    input wire                                rst,
    input wire                                sc_start,
    input wire [           `JX_NUM_PORTS-1:0] gnt_valid,
    input wire [`JX_NUM_PORTS*`JX_PORT_W-1:0] gnt_output,
    input wire [           `JX_NUM_PORTS-1:0] gnt_class,
    input wire [         2*`JX_NUM_PORTS-1:0] grant_reserve
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;

  logic [   P-1:0] last_valid_reg;
  logic [P*PW-1:0] last_output_reg;
  logic [   P-1:0] last_class_reg;
  logic            repeat_gnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_valid_reg <= '0;
    end else if (sc_start) begin
      last_valid_reg  <= gnt_valid;
      last_output_reg <= gnt_output;
      last_class_reg  <= gnt_class;
    end
  end

  always_comb begin
    repeat_gnt = 1'b0;
    for (int m = 0; m < P; m++)
    if (gnt_valid[m] && last_valid_reg[m] && gnt_class[m] == last_class_reg[m] &&
          gnt_output[m*PW+:PW] == last_output_reg[m*PW+:PW])
      repeat_gnt = 1'b1;
  end

  cp_voq_granted_twice :
  cover property (@(posedge clk) disable iff (rst) sc_start && repeat_gnt);

  cp_reserved_slot :
  cover property (@(posedge clk) disable iff (rst) sc_start && grant_reserve != 0);

endmodule

bind jx_matcher jx_cover_matcher u_cover (
    .clk          (clk),
    .rst          (rst),
    .sc_start     (sc_start),
    .gnt_valid    (gnt_valid),
    .gnt_output   (gnt_output),
    .gnt_class    (gnt_class),
    .grant_reserve(grant_reserve)
);

// ============================================================================
// Output resequencer
// ============================================================================
module jx_cover_output (
    input wire clk,
    input wire rst,
    input wire issue,
    input wire release_fire,
    input wire file_anon,
    input wire evt_kill,
    input wire evt_loss,
    input wire evt_late
);

  logic [1:0] chain_reg;

  // Chain length, saturating at 3
  always_ff @(posedge clk) begin
    if (rst || issue) chain_reg <= '0;
    else if (release_fire && chain_reg != 2'd3) chain_reg <= chain_reg + 1'b1;
  end

  cp_chain_3 :
  cover property (@(posedge clk) disable iff (rst) release_fire && chain_reg == 2'd2);

  cp_kill_token :
  cover property (@(posedge clk) disable iff (rst) evt_kill);

  cp_anon_token :
  cover property (@(posedge clk) disable iff (rst) file_anon);

  cp_loss_timeout :
  cover property (@(posedge clk) disable iff (rst) evt_loss);

  cp_late_copy :
  cover property (@(posedge clk) disable iff (rst) evt_late);

endmodule

bind jx_output jx_cover_output u_cover (
    .clk         (clk),
    .rst         (rst),
    .issue       (issue),
    .release_fire(release_fire),
    .file_anon   (file_anon),
    .evt_kill    (evt_kill),
    .evt_loss    (evt_loss),
    .evt_late    (evt_late)
);

// ============================================================================
// Group table
// ============================================================================
module jx_cover_group_table (
    input wire                     clk,
    input wire                     rst,
    input wire                     commit_busy,
    input wire [`JX_NUM_PORTS-1:0] lk_valid,
    input wire [`JX_NUM_PORTS-1:0] lk_ready
);

  cp_commit_with_lookups :
  cover property (@(posedge clk) disable iff (rst) commit_busy && (lk_valid & lk_ready) != 0);

endmodule

bind jx_group_table jx_cover_group_table u_cover (
    .clk        (clk),
    .rst        (rst),
    .commit_busy(commit_busy),
    .lk_valid   (lk_valid),
    .lk_ready   (lk_ready)
);

// ============================================================================
// Ingress
// ============================================================================
module jx_cover_ingress (
    input wire       clk,
    input wire       rst,
    input wire [1:0] xoff
);

  logic [1:0] last_xoff_reg;

  always_ff @(posedge clk) begin
    if (rst) last_xoff_reg <= '0;
    else last_xoff_reg <= xoff;
  end

  cp_xoff_raise :
  cover property (@(posedge clk) disable iff (rst) (xoff & ~last_xoff_reg) != 0);

  cp_xoff_drop :
  cover property (@(posedge clk) disable iff (rst) (~xoff & last_xoff_reg) != 0);

endmodule

bind jx_ingress jx_cover_ingress u_cover (
    .clk (clk),
    .rst (rst),
    .xoff(xoff)
);

// ============================================================================
// Egress
// ============================================================================
module jx_cover_egress (
    input wire       clk,
    input wire       rst,
    input wire [1:0] ob_avail,
    input wire       high_ok,
    input wire       low_ok,
    input wire       m_axis_tvalid,
    input wire       m_axis_tready
);

  cp_tready_stall :
  cover property (@(posedge clk) disable iff (rst) m_axis_tvalid && !m_axis_tready);

  cp_zero_credit :
  cover property (@(posedge clk) disable iff (rst)
      (ob_avail[0] && !high_ok) || (ob_avail[1] && !low_ok));

endmodule

bind jx_egress jx_cover_egress u_cover (
    .clk          (clk),
    .rst          (rst),
    .ob_avail     (ob_avail),
    .high_ok      (high_ok),
    .low_ok       (low_ok),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready)
);

// ============================================================================
// Slot timer
// ============================================================================
module jx_cover_slot_timer (
    input wire                   clk,
    input wire                   rst,
    input wire                   pulse_seen,
    input wire                   pos_aligned,
    input wire [`JX_PHASE_W-1:0] sc_phase
);

  cp_sync_mid_slot :
  cover property (@(posedge clk) disable iff (rst) pulse_seen && !pos_aligned);

  cp_stretched_sc :
  cover property (@(posedge clk) disable iff (rst) sc_phase == `JX_PHASE_IDLE);

endmodule

bind jx_slot_timer jx_cover_slot_timer u_cover (
    .clk        (clk),
    .rst        (rst),
    .pulse_seen (pulse_seen),
    .pos_aligned(pos_aligned),
    .sc_phase   (sc_phase)
);

// ============================================================================
// Top level
// ============================================================================
module jx_cover_top (
    input wire                                    clk,
    input wire                                    rst,
    input wire [            16*`JX_NUM_PORTS-1:0] ib_count,
    input wire [`JX_NUM_PORTS*`JX_CELL_CNT_W-1:0] mb_occupancy,
    input wire                                    gt_req,
    input wire                                    gt_write,
    input wire                                    gt_ack,
    input wire                                    gt_err,
    input wire                                    gt_commit,
    input wire [               `JX_NUM_PORTS-1:0] ing_evt_valid,
    input wire [               `JX_NUM_PORTS-1:0] ing_evt_drop,
    input wire [    `JX_NUM_PORTS*`JX_DROP_W-1:0] ing_evt_reason
);

  logic rst_last_reg;
  logic in_flight_reg;
  logic written_reg;

  // Cells in flight before a reset, and table writes since the last commit
  always_ff @(posedge clk) begin
    rst_last_reg  <= rst;
    in_flight_reg <= ib_count != 0 || mb_occupancy != 0;
    if (rst || gt_commit) written_reg <= 1'b0;
    else if (gt_req && gt_write && gt_ack && !gt_err) written_reg <= 1'b1;
  end

  cp_reset_in_flight :
  cover property (@(posedge clk) rst && rst_last_reg === 1'b0 && in_flight_reg);

  cp_group_rewritten_queued :
  cover property (@(posedge clk) disable iff (rst) gt_commit && written_reg && ib_count != 0);

  // Drop for want of an input-buffer slot
  logic no_slot;

  always_comb begin
    no_slot = 1'b0;
    for (int p = 0; p < `JX_NUM_PORTS; p++) begin
      if (ing_evt_valid[p] && ing_evt_drop[p] &&
          ing_evt_reason[p*`JX_DROP_W+:`JX_DROP_W] == `JX_DROP_NO_SLOT)
        no_slot = 1'b1;
    end
  end

  cp_no_slot_drop :
  cover property (@(posedge clk) disable iff (rst) no_slot);

endmodule

bind jx_top jx_cover_top u_cover (
    .clk           (clk),
    .rst           (unit_rst_reg[RST_SLOT_TIMER]),
    .ib_count      (ib_count),
    .mb_occupancy  (mb_occupancy),
    .gt_req        (gt_req),
    .gt_write      (gt_write),
    .gt_ack        (gt_ack),
    .gt_err        (gt_err),
    .gt_commit     (gt_commit),
    .ing_evt_valid (ing_evt_valid),
    .ing_evt_drop  (ing_evt_drop),
    .ing_evt_reason(ing_evt_reason)
);
