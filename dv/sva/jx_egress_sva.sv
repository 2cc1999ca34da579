// ============================================================================
// jx_egress_sva.sv : egress pick, credit and AXI source checks
// ============================================================================

`include "jx_defs.vh"

module jx_egress_sva (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase,
    input wire [            1:0] ob_avail,
    input wire                   ob_req,
    input wire                   ob_req_class,
    input wire [  `JX_AXI_W-1:0] m_axis_tdata,
    input wire                   m_axis_tvalid,
    input wire                   m_axis_tready,
    input wire                   m_axis_tlast,
    input wire                   m_axis_tuser,
    input wire [            7:0] credit_high,
    input wire [            7:0] credit_low,
    input wire [            1:0] cells,
    input wire                   close,
    input wire                   credit_load,
    input wire                   charge,
    input wire                   charged,
    input wire                   head_class
);

  // ==========================================================================
  // Checker state
  // ==========================================================================
  logic [3:0] gap_count;
  logic       started;
  logic [2:0] beat_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      gap_count  <= 4'd0;
      started    <= 1'b0;
      beat_count <= 3'd0;
    end else begin
      if (ob_req) begin
        gap_count <= 4'd0;
        started   <= 1'b1;
      end else if (gap_count != 4'd15) begin
        gap_count <= gap_count + 4'd1;
      end
      if (m_axis_tvalid && m_axis_tready && !close) beat_count <= beat_count + 3'd1;
    end
  end

  // ==========================================================================
  // Cell starts
  // ==========================================================================
  a_req_phase :
  assert property (@(posedge clk) disable iff (rst) ob_req |-> sc_phase == 3'd5);

  a_req_avail :
  assert property (@(posedge clk) disable iff (rst) ob_req |-> ob_avail[ob_req_class]);

  a_req_spacing :
  assert property (@(posedge clk) disable iff (rst) ob_req && started |-> gap_count >= 4'd11);

  a_req_credit :
  assert property (@(posedge clk) disable iff (rst)
      ob_req |-> (ob_req_class ? credit_low : credit_high) != 8'd0);

  a_req_room :
  assert property (@(posedge clk) disable iff (rst) ob_req |-> cells != 2'd2);

  a_cells_range :
  assert property (@(posedge clk) disable iff (rst) cells <= 2'd2);

  // ==========================================================================
  // AXI source
  // ==========================================================================
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !m_axis_tvalid);

  a_valid_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_data_stable :
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  a_last_beat :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !close |-> m_axis_tlast == (beat_count == 3'd7));

  a_user_last :
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid && m_axis_tuser |-> m_axis_tlast);

  a_close_beat :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && close |-> m_axis_tlast && m_axis_tuser && m_axis_tdata == '0);

  // ==========================================================================
  // Downstream credits
  // ==========================================================================
  a_first_beat_charged :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !close && beat_count == 3'd0 |-> charged || charge);

  a_charge_once :
  assert property (@(posedge clk) disable iff (rst) charge |-> !charged);

  a_credit_no_wrap :
  assert property (@(posedge clk) disable iff (rst)
      !credit_load && charge && !head_class |-> credit_high != 8'd0);

  a_credit_no_wrap_low :
  assert property (@(posedge clk) disable iff (rst)
      !credit_load && charge && head_class |-> credit_low != 8'd0);

  c_reload_charge :
  cover property (@(posedge clk) disable iff (rst) credit_load && charge);

  c_low_start :
  cover property (@(posedge clk) disable iff (rst) ob_req && ob_req_class);

  c_stall :
  cover property (@(posedge clk) disable iff (rst) m_axis_tvalid && !m_axis_tready);

endmodule

bind jx_egress jx_egress_sva u_sva (
    .clk          (clk),
    .rst          (rst),
    .sc_phase     (sc_phase),
    .ob_avail     (ob_avail),
    .ob_req       (ob_req),
    .ob_req_class (ob_req_class),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .credit_high  (credit_reg[0]),
    .credit_low   (credit_reg[1]),
    .cells        (cells_reg),
    .close        (close_reg),
    .credit_load  (load_reg),
    .charge       (charge),
    .charged      (charged_reg[pin_ptr_reg]),
    .head_class   (pin_class)
);
