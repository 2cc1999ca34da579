// ============================================================================
// jx_ingress.v : ingress port, header check, fanout and admission
// ============================================================================

`include "jx_defs.vh"

module jx_ingress (
    input wire clk,
    input wire rst,

    // AXI4-Stream sink
    input  wire [`JX_AXI_W-1:0] s_axis_tdata,
    input  wire                 s_axis_tvalid,
    output wire                 s_axis_tready,
    input  wire                 s_axis_tlast,
    input  wire                 s_axis_tuser,

    // Configuration
    input wire        cfg_enable,
    input wire [ 7:0] cfg_class_map,
    input wire [ 7:0] cfg_port_limit,
    input wire [15:0] cfg_class_limit,
    input wire [15:0] cfg_xoff_on,
    input wire [15:0] cfg_xoff_off,
    input wire        init_busy,

    // Group lookup
    output wire                     m_lookup_valid,
    input  wire                     m_lookup_ready,
    output wire [  `JX_GROUP_W-1:0] m_lookup_group,
    input  wire                     s_lookup_rsp_valid,
    input  wire [`JX_NUM_PORTS-1:0] s_lookup_rsp_fanout,
    input  wire                     s_lookup_rsp_uncorr,

    // Congestion, bit class * NUM_PORTS + output
    input wire [2*`JX_NUM_PORTS-1:0] cong_mask,

    // Input buffer free list
    input  wire                  ib_free_valid,
    input  wire [`JX_CELL_W-1:0] ib_free_cell,
    output wire                  ib_free_take,

    // Input buffer word writes
    output wire                      m_ibw_valid,
    input  wire                      m_ibw_ready,
    output wire [    `JX_CELL_W-1:0] m_ibw_cell,
    output wire [`JX_WORD_IDX_W-1:0] m_ibw_word,
    output wire [    `JX_WORD_W-1:0] m_ibw_data,

    // Enqueue and release
    output wire                     ib_enq_valid,
    output wire [   `JX_CELL_W-1:0] ib_enq_cell,
    output wire                     ib_enq_class,
    output wire [    `JX_FCN_W-1:0] ib_enq_fcn,
    output wire [`JX_NUM_PORTS-1:0] ib_enq_fanout,
    output wire                     ib_rel_valid,
    output wire [   `JX_CELL_W-1:0] ib_rel_cell,
    input  wire [             15:0] ib_count,

    // Flow control to the line card, bit per class
    output wire [1:0] xoff,

    // Events, one per cell at its last beat
    output wire                  evt_valid,
    output wire                  evt_class,
    output wire                  evt_drop,
    output wire [`JX_DROP_W-1:0] evt_reason,
    output wire                  evt_pruned
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer FW = `JX_FCN_W;
  localparam integer CW = `JX_CELL_W;
  localparam integer GW = `JX_GROUP_W;
  localparam integer AW = `JX_AXI_W;
  localparam integer DW = `JX_DATA_W;
  localparam integer WW = `JX_WORD_W;
  localparam integer WIW = `JX_WORD_IDX_W;
  localparam integer HDR_W = 8 * `JX_HDR_BYTES;
  localparam integer BEAT_W = AW + 2;
  localparam integer BEAT_DEPTH = 4;
  localparam integer LK_DEPTH = 2;
  localparam integer RSP_DEPTH = 3;
  localparam integer CREDIT_W = 2;
  localparam integer CELLQ_DEPTH = 2;
  // Cells that hold a slot before their verdict: the one at the beat FIFO,
  // one in each word stage, the cell queue and the verdict stage
  localparam integer HOLDERS = CELLQ_DEPTH + 4;
  localparam integer HOLDER_W = $clog2(HOLDERS + 1);
  // Cycles from ib_rel_valid to the offer of that slot by an empty free list
  localparam integer RETURN_CYCLES = 3;
  // Cycles between an enqueue and the next admission decision, so that the
  // input buffer count seen by that decision includes the enqueue
  localparam integer GAP_W = 2;
  localparam [GAP_W-1:0] ENQ_GAP = 2'd2;
  localparam integer LAST_BEAT_I = `JX_BEATS - 1;
  localparam [2:0] LAST_BEAT = LAST_BEAT_I[2:0];
  localparam [CREDIT_W-1:0] CREDIT_MAX = RSP_DEPTH[CREDIT_W-1:0];

  // Cell record fields
  localparam integer I_CELL = 0;
  localparam integer I_SLOT = I_CELL + CW;
  localparam integer I_ENABLE = I_SLOT + 1;
  localparam integer I_LENGTH = I_ENABLE + 1;
  localparam integer I_TUSER = I_LENGTH + 1;
  localparam integer I_HDROK = I_TUSER + 1;
  localparam integer I_MCAST = I_HDROK + 1;
  localparam integer I_CLASS = I_MCAST + 1;
  localparam integer I_LOOKUP = I_CLASS + 1;
  localparam integer I_DEST = I_LOOKUP + 1;
  localparam integer INFO_W = I_DEST + PW;

  // ==========================================================================
  // Beat FIFO
  // ==========================================================================
  localparam integer FIFO_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam [FIFO_CNT_W-1:0] FIFO_FULL = BEAT_DEPTH[FIFO_CNT_W-1:0];

  // The FIFO's own ready is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            fifo_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                            fifo_m_valid;
  wire [              BEAT_W-1:0] fifo_m_data;
  wire                            pop;
  wire [          FIFO_CNT_W-1:0] fifo_count;
  wire                            beat_push = s_axis_tvalid && s_axis_tready;

  jx_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(beat_push),
      .s_ready(fifo_s_ready),
      .s_data ({s_axis_tuser, s_axis_tlast, s_axis_tdata}),
      .m_valid(fifo_m_valid),
      .m_ready(pop),
      .m_data (fifo_m_data),
      .count  (fifo_count)
  );

  // Ready is registered from the FIFO level after this cycle. It is gated
  // with rst because the core reset asserts asynchronously.
  wire [FIFO_CNT_W-1:0] fifo_count_next = fifo_count + {{(FIFO_CNT_W - 1) {1'b0}}, beat_push}
      - {{(FIFO_CNT_W - 1) {1'b0}}, pop};
  reg ready_reg;

  always @(posedge clk) begin
    if (rst) ready_reg <= 1'b0;
    else ready_reg <= !init_busy && (fifo_count_next != FIFO_FULL);
  end

  assign s_axis_tready = ready_reg && !rst;

  wire [   AW-1:0] beat_data = fifo_m_data[AW-1:0];
  wire             beat_last = fifo_m_data[AW];
  wire             beat_user = fifo_m_data[AW+1];

  // ==========================================================================
  // Beat sequencing
  // ==========================================================================
  reg  [      2:0] beat_idx_reg;
  reg              discard_reg;
  reg  [   CW-1:0] cur_cell_reg;
  reg              cur_slot_reg;
  reg              cur_enable_reg;
  reg              cur_class_reg;
  reg              cur_lookup_reg;
  reg  [   AW-1:0] half_reg;
  reg  [HDR_W-1:0] hdr_reg;
  reg              hdr_ok_reg;

  wire             w1_ready;
  wire             lookup_ok;
  reg              take_reg;
  reg              spare_valid_reg;
  reg  [   CW-1:0] spare_cell_reg;
  wire             slot_due;

  // The take of a free slot is registered, so the buffer still offers that
  // slot in the next cycle, where it is not taken again. A first beat that
  // finds no slot waits while a slot of an earlier cell can still come back.
  wire             slot_offer = spare_valid_reg || (ib_free_valid && !take_reg);
  wire [   CW-1:0] offer_cell = spare_valid_reg ? spare_cell_reg : ib_free_cell;

  wire             first = (beat_idx_reg == 3'd0) && !discard_reg;
  wire             cell_end = !discard_reg && (beat_last || (beat_idx_reg == LAST_BEAT));
  wire             odd = beat_idx_reg[0];
  wire             first_slot = cfg_enable && slot_offer;
  // The wait ends when the beat FIFO is full, so a late verdict can cost the
  // cell behind it its slot but never holds the port below one cell per slot
  wire             slot_wait = first && cfg_enable && !slot_offer && slot_due && (fifo_count != FIFO_FULL);
  wire             first_lookup = first_slot && beat_data[`JX_HDR_MCAST_BIT];
  wire             first_class = cfg_class_map[beat_data[`JX_HDR_PRIO_MSB:`JX_HDR_PRIO_LSB]];
  wire             cur_slot = first ? first_slot : cur_slot_reg;
  wire [   CW-1:0] cur_cell = first ? offer_cell : cur_cell_reg;
  wire             emit = !discard_reg && (odd || cell_end) && (cur_slot || cell_end);
  wire             need_lookup = first && first_lookup;

  assign pop = fifo_m_valid && (!emit || w1_ready) && (!need_lookup || lookup_ok) && !slot_wait;

  wire slot_taken = pop && first && first_slot;
  wire spare_take = slot_taken && spare_valid_reg;

  always @(posedge clk) begin
    if (rst) take_reg <= 1'b0;
    else take_reg <= slot_taken && !spare_valid_reg;
  end

  assign ib_free_take = take_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_idx_reg <= 3'd0;
      discard_reg  <= 1'b0;
    end else if (pop) begin
      if (discard_reg) begin
        if (beat_last) discard_reg <= 1'b0;
      end else if (cell_end) begin
        beat_idx_reg <= 3'd0;
        if (!beat_last) discard_reg <= 1'b1;
      end else begin
        beat_idx_reg <= beat_idx_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cur_slot_reg   <= 1'b0;
      cur_lookup_reg <= 1'b0;
    end else if (pop && first) begin
      cur_slot_reg   <= first_slot;
      cur_lookup_reg <= first_lookup;
    end
  end

  always @(posedge clk) begin
    if (pop && first) begin
      cur_cell_reg   <= offer_cell;
      cur_enable_reg <= cfg_enable;
      cur_class_reg  <= first_class;
      hdr_reg        <= beat_data[HDR_W-1:0];
    end
    if (pop && !odd) half_reg <= beat_data;
  end

  // --------------------------------------------------------------------------
  // Header check, one cycle after the first beat
  // --------------------------------------------------------------------------
  function [7:0] crc8;
    input [HDR_W-9:0] bytes;
    integer n;
    integer m;
    reg     feedback;
    begin
      crc8 = 8'h00;
      for (n = 0; n < `JX_HDR_BYTES - 1; n = n + 1) begin
        for (m = 7; m >= 0; m = m - 1) begin
          feedback = crc8[7] ^ bytes[8*n+m];
          crc8     = {crc8[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
        end
      end
    end
  endfunction

  // Check bits as balanced XOR trees. The CRC is linear with a zero start,
  // so each check bit is the XOR of a fixed set of header bits, which the
  // serial form gives at elaboration.
  function [HDR_W-9:0] crc8_mask;
    input [2:0] check_bit;
    integer j;
    reg [7:0] unit_crc;
    begin
      for (j = 0; j < HDR_W - 8; j = j + 1) begin
        unit_crc     = crc8({{(HDR_W - 9) {1'b0}}, 1'b1} << j);
        crc8_mask[j] = unit_crc[check_bit];
      end
    end
  endfunction

  wire [7:0] hdr_crc;

  genvar gc;
  generate
    for (gc = 0; gc < 8; gc = gc + 1) begin : g_crc
      localparam [2:0] CHECK_BIT = gc;
      localparam [HDR_W-9:0] MASK = crc8_mask(CHECK_BIT);
      assign hdr_crc[gc] = ^(hdr_reg[HDR_W-9:0] & MASK);
    end
  endgenerate

  wire hdr_mcast = hdr_reg[`JX_HDR_MCAST_BIT];
  wire [GW-1:0] hdr_dest = hdr_reg[`JX_HDR_DEST_MSB:`JX_HDR_DEST_LSB];
  wire hdr_ok_next = (hdr_reg[`JX_HDR_VER_MSB:`JX_HDR_VER_LSB] == `JX_HDR_VERSION)
      && (hdr_reg[`JX_HDR_RSVD0_MSB:`JX_HDR_RSVD0_LSB] == 4'h0)
      && (hdr_reg[`JX_HDR_RSVD1_MSB:`JX_HDR_RSVD1_LSB] == 8'h00)
      && (hdr_reg[`JX_HDR_CRC_MSB:`JX_HDR_CRC_LSB] == hdr_crc)
      && (hdr_mcast || (hdr_dest[GW-1:PW] == {(GW - PW) {1'b0}}));

  always @(posedge clk) hdr_ok_reg <= hdr_ok_next;

  // --------------------------------------------------------------------------
  // Cell record at the last beat
  // --------------------------------------------------------------------------
  reg [INFO_W-1:0] end_info;

  always @* begin
    end_info             = {INFO_W{1'b0}};
    end_info[I_CELL+:CW] = cur_cell;
    end_info[I_SLOT]     = cur_slot;
    end_info[I_ENABLE]   = first ? cfg_enable : cur_enable_reg;
    end_info[I_LENGTH]   = !((beat_idx_reg == LAST_BEAT) && beat_last);
    end_info[I_TUSER]    = beat_user;
    end_info[I_HDROK]    = hdr_ok_reg;
    end_info[I_MCAST]    = hdr_mcast;
    end_info[I_CLASS]    = first ? first_class : cur_class_reg;
    end_info[I_LOOKUP]   = first ? first_lookup : cur_lookup_reg;
    end_info[I_DEST+:PW] = hdr_dest[PW-1:0];
  end

  // ==========================================================================
  // Word assembly and encoding
  // ==========================================================================
  reg w1_valid_reg;
  reg [DW-1:0] w1_data_reg;
  reg [CW-1:0] w1_cell_reg;
  reg [WIW-1:0] w1_word_reg;
  reg w1_we_reg;
  reg w1_last_reg;
  reg [INFO_W-1:0] w1_info_reg;

  reg w2_valid_reg;
  reg [WW-1:0] w2_code_reg;
  reg [CW-1:0] w2_cell_reg;
  reg [WIW-1:0] w2_word_reg;
  reg w2_we_reg;
  reg w2_last_reg;
  reg [INFO_W-1:0] w2_info_reg;

  wire cellq_s_ready;
  wire w2_done = w2_valid_reg && (!w2_we_reg || m_ibw_ready) && (!w2_last_reg || cellq_s_ready);
  wire w1_move = w1_valid_reg && (!w2_valid_reg || w2_done);
  wire w1_load = pop && emit;
  wire [WW-1:0] w1_code;

  assign w1_ready = !w1_valid_reg || w1_move;

  jx_word_enc u_word_enc (
      .data_in (w1_data_reg),
      .word_out(w1_code)
  );

  always @(posedge clk) begin
    if (rst) begin
      w1_valid_reg <= 1'b0;
      w2_valid_reg <= 1'b0;
    end else begin
      if (w1_load) w1_valid_reg <= 1'b1;
      else if (w1_move) w1_valid_reg <= 1'b0;
      if (w1_move) w2_valid_reg <= 1'b1;
      else if (w2_done) w2_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w1_load) begin
      w1_data_reg <= odd ? {beat_data, half_reg} : {{AW{1'b0}}, beat_data};
      w1_cell_reg <= cur_cell;
      w1_word_reg <= beat_idx_reg[2:1];
      w1_we_reg   <= cur_slot;
      w1_last_reg <= cell_end;
      w1_info_reg <= end_info;
    end
    if (w1_move) begin
      w2_code_reg <= w1_code;
      w2_cell_reg <= w1_cell_reg;
      w2_word_reg <= w1_word_reg;
      w2_we_reg   <= w1_we_reg;
      w2_last_reg <= w1_last_reg;
      w2_info_reg <= w1_info_reg;
    end
  end

  // The last word waits for room in the cell queue before it is offered, so
  // the enqueue can never overtake the data.
  assign m_ibw_valid = w2_valid_reg && w2_we_reg && (!w2_last_reg || cellq_s_ready);
  assign m_ibw_cell  = w2_cell_reg;
  assign m_ibw_word  = w2_word_reg;
  assign m_ibw_data  = w2_code_reg;

  // ==========================================================================
  // Group lookups
  // ==========================================================================
  wire                           lkq_s_ready;
  wire                           lkq_push = pop && need_lookup;
  wire                           rspq_m_valid;
  wire [                    P:0] rspq_m_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           rspq_s_ready;
  wire                           rsp_pop;
  reg  [           CREDIT_W-1:0] credit_reg;
  wire [ $clog2(LK_DEPTH+1)-1:0] lkq_count;
  wire [$clog2(RSP_DEPTH+1)-1:0] rspq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lookup_ok = lkq_s_ready && (credit_reg != CREDIT_MAX);

  jx_fifo #(
      .WIDTH(GW),
      .DEPTH(LK_DEPTH)
  ) u_lookup_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(lkq_push),
      .s_ready(lkq_s_ready),
      .s_data (beat_data[`JX_HDR_DEST_MSB:`JX_HDR_DEST_LSB]),
      .m_valid(m_lookup_valid),
      .m_ready(m_lookup_ready),
      .m_data (m_lookup_group),
      .count  (lkq_count)
  );

  // Responses always find room, because a lookup is only issued with a credit
  jx_fifo #(
      .WIDTH(P + 1),
      .DEPTH(RSP_DEPTH)
  ) u_response_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_lookup_rsp_valid),
      .s_ready(rspq_s_ready),
      .s_data ({s_lookup_rsp_uncorr, s_lookup_rsp_fanout}),
      .m_valid(rspq_m_valid),
      .m_ready(rsp_pop),
      .m_data (rspq_m_data),
      .count  (rspq_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= {CREDIT_W{1'b0}};
    end else begin
      credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, lkq_push}
          - {{(CREDIT_W - 1) {1'b0}}, rsp_pop};
    end
  end

  // ==========================================================================
  // Cell queue
  // ==========================================================================
  wire                             cellq_push = w2_done && w2_last_reg;
  wire                             cellq_m_valid;
  wire [               INFO_W-1:0] head;
  wire                             d0_go;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(CELLQ_DEPTH+1)-1:0] cellq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jx_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(CELLQ_DEPTH)
  ) u_cell_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cellq_push),
      .s_ready(cellq_s_ready),
      .s_data (w2_info_reg),
      .m_valid(cellq_m_valid),
      .m_ready(d0_go),
      .m_data (head),
      .count  (cellq_count)
  );

  // ==========================================================================
  // Fanout resolution
  // ==========================================================================
  reg d1_valid_reg;
  reg d1_may_enq_reg;
  reg [CW-1:0] d1_cell_reg;
  reg d1_slot_reg;
  reg d1_enable_reg;
  reg d1_length_reg;
  reg d1_tuser_reg;
  reg d1_hdr_ok_reg;
  reg d1_mcast_reg;
  reg d1_class_reg;
  reg d1_uncorr_reg;
  reg [P-1:0] d1_fanout_reg;
  reg [GAP_W-1:0] gap_reg;

  wire head_lookup = head[I_LOOKUP];
  wire [P-1:0] unicast_fanout = {{(P - 1) {1'b0}}, 1'b1} << head[I_DEST+:PW];
  wire head_uncorr = head_lookup && rspq_m_data[P];
  wire             head_may_enq = head[I_ENABLE] && head[I_SLOT] && !head[I_LENGTH]
      && !head[I_TUSER] && head[I_HDROK] && !head_uncorr;

  assign d0_go = cellq_m_valid && (!head_lookup || rspq_m_valid)
      && (gap_reg == {GAP_W{1'b0}}) && !(d1_valid_reg && d1_may_enq_reg);
  assign rsp_pop = d0_go && head_lookup;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg   <= 1'b0;
      d1_may_enq_reg <= 1'b0;
    end else begin
      d1_valid_reg   <= d0_go;
      d1_may_enq_reg <= d0_go && head_may_enq;
    end
  end

  always @(posedge clk) begin
    if (d0_go) begin
      d1_cell_reg   <= head[I_CELL+:CW];
      d1_slot_reg   <= head[I_SLOT];
      d1_enable_reg <= head[I_ENABLE];
      d1_length_reg <= head[I_LENGTH];
      d1_tuser_reg  <= head[I_TUSER];
      d1_hdr_ok_reg <= head[I_HDROK];
      d1_mcast_reg  <= head[I_MCAST];
      d1_class_reg  <= head[I_CLASS];
      d1_uncorr_reg <= head_uncorr;
      if (head_lookup) d1_fanout_reg <= rspq_m_data[P-1:0];
      else if (head[I_MCAST]) d1_fanout_reg <= {P{1'b0}};
      else d1_fanout_reg <= unicast_fanout;
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================
  wire [           7:0] class_count = d1_class_reg ? ib_count[15:8] : ib_count[7:0];
  wire [           7:0] class_limit = d1_class_reg ? cfg_class_limit[15:8] : cfg_class_limit[7:0];
  wire [           8:0] port_count = {1'b0, ib_count[7:0]} + {1'b0, ib_count[15:8]};
  wire                  port_ok = port_count < {1'b0, cfg_port_limit};
  wire                  class_ok = class_count < class_limit;
  wire [         P-1:0] class_mask = cong_mask[d1_class_reg*P+:P];
  wire [         P-1:0] pruned = d1_fanout_reg & ~class_mask;
  wire [        FW-1:0] fcn;
  reg                   drop;
  reg  [`JX_DROP_W-1:0] reason;

  jx_popcount #(
      .WIDTH  (P),
      .COUNT_W(FW)
  ) u_fcn (
      .bits (d1_fanout_reg),
      .count(fcn)
  );

  always @* begin
    drop   = 1'b1;
    reason = `JX_DROP_ADMIT;
    if (!d1_enable_reg) reason = `JX_DROP_DISABLED;
    else if (!d1_slot_reg) reason = `JX_DROP_NO_SLOT;
    else if (d1_length_reg) reason = `JX_DROP_LENGTH;
    else if (d1_tuser_reg) reason = `JX_DROP_TUSER;
    else if (!d1_hdr_ok_reg) reason = `JX_DROP_HEADER;
    else if (d1_mcast_reg && d1_uncorr_reg) reason = `JX_DROP_GROUP_ECC;
    else if (d1_fanout_reg == {P{1'b0}}) reason = `JX_DROP_EMPTY;
    else if ((pruned == {P{1'b0}}) || !port_ok || !class_ok) reason = `JX_DROP_ADMIT;
    else drop = 1'b0;
  end

  reg                  enq_valid_reg;
  reg [        CW-1:0] enq_cell_reg;
  reg                  enq_class_reg;
  reg [        FW-1:0] enq_fcn_reg;
  reg [         P-1:0] enq_fanout_reg;
  reg                  rel_valid_reg;
  reg                  evt_valid_reg;
  reg                  evt_drop_reg;
  reg [`JX_DROP_W-1:0] evt_reason_reg;
  reg                  evt_pruned_reg;

  // A dropped cell leaves its slot in the spare for the next first beat. The
  // slot goes back to the buffer only when the spare already holds one.
  wire freed = d1_valid_reg && drop && d1_slot_reg;
  wire spare_load = freed && (!spare_valid_reg || spare_take);

  always @(posedge clk) begin
    if (rst) begin
      enq_valid_reg <= 1'b0;
      rel_valid_reg <= 1'b0;
      evt_valid_reg <= 1'b0;
      gap_reg       <= {GAP_W{1'b0}};
    end else begin
      enq_valid_reg <= d1_valid_reg && !drop;
      rel_valid_reg <= freed && !spare_load;
      evt_valid_reg <= d1_valid_reg;
      if (d1_valid_reg && !drop) gap_reg <= ENQ_GAP;
      else if (gap_reg != {GAP_W{1'b0}}) gap_reg <= gap_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (d1_valid_reg) begin
      enq_cell_reg   <= d1_cell_reg;
      enq_class_reg  <= d1_class_reg;
      enq_fcn_reg    <= fcn;
      enq_fanout_reg <= pruned;
      evt_drop_reg   <= drop;
      evt_reason_reg <= reason;
      evt_pruned_reg <= !drop && (pruned != d1_fanout_reg);
    end
  end

  assign ib_enq_valid  = enq_valid_reg;
  assign ib_enq_cell   = enq_cell_reg;
  assign ib_enq_class  = enq_class_reg;
  assign ib_enq_fcn    = enq_fcn_reg;
  assign ib_enq_fanout = enq_fanout_reg;
  assign ib_rel_valid  = rel_valid_reg;
  assign ib_rel_cell   = enq_cell_reg;
  assign evt_valid     = evt_valid_reg;
  assign evt_class     = enq_class_reg;
  assign evt_drop      = evt_drop_reg;
  assign evt_reason    = evt_reason_reg;
  assign evt_pruned    = evt_pruned_reg;

  // ==========================================================================
  // Slots that can come back
  // ==========================================================================
  // Cells that took a slot and have no verdict yet, and slots released to
  // the buffer in the last RETURN_CYCLES cycles. The buffer offers a slot
  // RETURN_CYCLES cycles after a release, even from an empty free list.
  reg [HOLDER_W-1:0] holders_reg;
  reg [RETURN_CYCLES-2:0] return_reg;

  always @(posedge clk) begin
    if (rst) begin
      holders_reg     <= {HOLDER_W{1'b0}};
      return_reg      <= {(RETURN_CYCLES - 1) {1'b0}};
      spare_valid_reg <= 1'b0;
    end else begin
      holders_reg <= holders_reg + {{(HOLDER_W - 1) {1'b0}}, slot_taken}
          - {{(HOLDER_W - 1) {1'b0}}, d1_valid_reg && d1_slot_reg};
      return_reg <= {return_reg[RETURN_CYCLES-3:0], rel_valid_reg};
      if (spare_load) spare_valid_reg <= 1'b1;
      else if (spare_take) spare_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (spare_load) spare_cell_reg <= d1_cell_reg;
  end

  assign slot_due = (holders_reg != {HOLDER_W{1'b0}}) || rel_valid_reg
      || (return_reg != {(RETURN_CYCLES - 1) {1'b0}});

  // ==========================================================================
  // XOFF per class
  // ==========================================================================
  reg [15:0] count_reg;
  reg [ 1:0] xoff_reg;
  integer    c;

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= 16'd0;
      xoff_reg  <= 2'b00;
    end else begin
      count_reg <= ib_count;
      for (c = 0; c < 2; c = c + 1) begin
        if (count_reg[8*c+:8] >= cfg_xoff_on[8*c+:8]) xoff_reg[c] <= 1'b1;
        else if (count_reg[8*c+:8] <= cfg_xoff_off[8*c+:8]) xoff_reg[c] <= 1'b0;
      end
    end
  end

  assign xoff = xoff_reg;

endmodule
