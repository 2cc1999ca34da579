// ============================================================================
// jx_egress.v : egress scheduler, downstream credits and AXI source
// ============================================================================

`include "jx_defs.vh"

module jx_egress (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Configuration
    input wire [ 7:0] cfg_weight,
    input wire        cfg_credit_load,
    input wire [15:0] cfg_credit_value,

    // Output buffer read port
    input  wire [           1:0] ob_avail,
    output wire                  ob_req,
    output wire                  ob_req_class,
    input  wire                  ob_word_valid,
    input  wire [`JX_DATA_W-1:0] ob_word,
    input  wire                  ob_word_bad,

    // AXI4-Stream source
    output wire [`JX_AXI_W-1:0] m_axis_tdata,
    output wire                 m_axis_tvalid,
    input  wire                 m_axis_tready,
    output wire                 m_axis_tlast,
    output wire                 m_axis_tuser,

    // Downstream credit pulses, bit per class
    input wire [1:0] credit_return,

    // Events
    output wire evt_valid,
    output wire evt_class,
    output wire evt_bad
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer CREDIT_W = 8;
  localparam integer TOKEN_W = 10;
  localparam integer GAP_W = 4;
  localparam integer BEAT_W = 3;
  localparam integer ENTRIES = 2;
  localparam integer CELLS_W = 2;
  localparam integer WORDS = `JX_WORDS;
  localparam integer WORD_W = 2;
  localparam integer WORD_LAST_INT = WORDS - 1;
  localparam integer AW = `JX_AXI_W;
  localparam integer DW = `JX_DATA_W;
  localparam [TOKEN_W-1:0] TOKEN_SHARE = 10'd256;
  localparam [TOKEN_W-1:0] TOKEN_CAP = 10'd512;
  localparam [GAP_W-1:0] GAP_MIN = 4'd11;
  localparam [`JX_PHASE_W-1:0] PHASE_PICK = 3'd4;
  localparam [BEAT_W-1:0] BEAT_LAST = 3'd7;
  localparam [CREDIT_W-1:0] CREDIT_MAX = 8'hff;
  localparam [CELLS_W-1:0] CELLS_FULL = ENTRIES[CELLS_W-1:0];
  localparam [WORD_W-1:0] WORD_LAST = WORD_LAST_INT[WORD_W-1:0];

  // --------------------------------------------------------------------------
  // Phase register
  // --------------------------------------------------------------------------
  wire [`JX_PHASE_W-1:0] sc_phase;
  wire                   sc_start_unused;
  wire                   sc_second_unused;
  wire                   slot_start;

  jx_sc_grid u_grid (
      .clk           (clk),
      .rst           (rst),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .sc_phase      (sc_phase),
      .sc_start      (sc_start_unused),
      .sc_second     (sc_second_unused),
      .slot_start    (slot_start)
  );

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [ TOKEN_W-1:0] token_reg;
  reg  [ TOKEN_W-1:0] token_next;
  reg  [CREDIT_W-1:0] credit_reg          [            0:1];
  reg  [CREDIT_W-1:0] credit_next         [            0:1];
  reg                 load_reg;
  reg  [        15:0] load_value_reg;
  reg  [   GAP_W-1:0] gap_reg;
  reg  [ CELLS_W-1:0] cells_reg;
  reg  [ CELLS_W-1:0] cells_next;
  reg                 start_reg;
  reg                 start_class_reg;
  reg                 req_ptr_reg;
  reg                 wr_ptr_reg;
  reg  [  WORD_W-1:0] wr_word_reg;
  reg                 rd_ptr_reg;
  reg  [  BEAT_W-1:0] beat_reg;
  reg                 pin_ptr_reg;
  reg                 close_reg;
  reg  [      DW-1:0] buf_data_reg        [0:ENTRIES*WORDS-1];
  reg  [ENTRIES*WORDS-1:0] buf_ready_reg;
  reg  [ ENTRIES-1:0] buf_bad_reg;
  reg  [ ENTRIES-1:0] buf_class_reg;
  reg  [ ENTRIES-1:0] buf_busy_reg;
  reg  [ ENTRIES-1:0] buf_busy_next;
  reg  [ ENTRIES-1:0] charged_reg;
  reg  [ ENTRIES-1:0] charged_next;
  reg                 charge_reg;
  reg                 out_valid_reg;
  reg  [      AW-1:0] out_data_reg;
  reg                 out_last_reg;
  reg                 out_user_reg;
  reg                 evt_valid_reg;
  reg                 evt_class_reg;
  reg                 evt_bad_reg;

  // --------------------------------------------------------------------------
  // Pin handshake
  // --------------------------------------------------------------------------
  wire                out_take = out_valid_reg && m_axis_tready;
  wire                out_free = !out_valid_reg || m_axis_tready;
  wire                close_fire = out_take && close_reg;
  wire                pin_done = out_take && !close_reg && out_last_reg;
  wire                pin_class = buf_class_reg[pin_ptr_reg];
  wire                charge = charge_reg;
  wire                start = start_reg;

  // --------------------------------------------------------------------------
  // Downstream credits
  // --------------------------------------------------------------------------
  // A credit write is registered here and takes effect in the next cycle,
  // so the first-beat check below knows the count one cycle ahead.
  // A load, a return and a charge in one cycle give the load value plus one
  // minus one. A return at the maximum is lost.
  reg [CREDIT_W-1:0] credit_base[0:1];
  reg [CREDIT_W-1:0] credit_ahead[0:1];
  integer cc;

  always @(*) begin
    for (cc = 0; cc < 2; cc = cc + 1) begin
      credit_base[cc] = load_reg ? load_value_reg[cc*CREDIT_W+:CREDIT_W] : credit_reg[cc];
      credit_next[cc] = credit_base[cc];
      if (credit_return[cc] && credit_next[cc] != CREDIT_MAX)
        credit_next[cc] = credit_next[cc] + 1'b1;
      if (charge && (pin_class == cc[0])) credit_next[cc] = credit_next[cc] - 1'b1;
      credit_ahead[cc] = cfg_credit_load ? cfg_credit_value[cc*CREDIT_W+:CREDIT_W] : credit_next[cc];
    end
  end

  // --------------------------------------------------------------------------
  // Beat source
  // --------------------------------------------------------------------------
  // A word that arrives while its first beat is due goes straight to the
  // output register, so the first beat leaves in the cycle after the word.
  wire [1:0] beat_word = beat_reg[BEAT_W-1:1];
  wire [2:0] beat_slot = {rd_ptr_reg, beat_word};
  wire head_class = buf_class_reg[rd_ptr_reg];
  wire first_beat = (beat_reg == {BEAT_W{1'b0}});
  wire last_beat = (beat_reg == BEAT_LAST);
  wire bypass = !buf_ready_reg[beat_slot] && ({wr_ptr_reg, wr_word_reg} == beat_slot);
  wire beat_ready = buf_ready_reg[beat_slot] || (bypass && ob_word_valid);
  wire head_credit = credit_ahead[head_class] != {CREDIT_W{1'b0}};
  wire beat_ok = beat_ready && (!first_beat || head_credit);
  wire out_load = out_free && (!close_reg || out_valid_reg);
  wire beat_load = out_load && beat_ok;
  wire source_done = beat_load && last_beat;

  wire [DW-1:0] beat_word_data = bypass ? ob_word : buf_data_reg[beat_slot];
  wire [AW-1:0] beat_data = beat_reg[0] ? beat_word_data[DW-1:AW] : beat_word_data[AW-1:0];

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  // The data is loaded only with a beat, so an idle port holds its last beat
  // instead of an entry that was never written.
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_data_reg  <= {AW{1'b0}};
      out_last_reg  <= 1'b1;
      out_user_reg  <= 1'b1;
    end else begin
      if (out_load) begin
        out_valid_reg <= beat_ok;
        out_last_reg  <= last_beat;
        out_user_reg  <= last_beat && buf_bad_reg[rd_ptr_reg];
      end else if (close_reg) begin
        out_valid_reg <= 1'b1;
      end
      if (beat_load) out_data_reg <= beat_data;
    end
  end

  assign m_axis_tvalid = out_valid_reg && !rst;
  assign m_axis_tdata  = out_data_reg;
  assign m_axis_tlast  = out_last_reg;
  assign m_axis_tuser  = out_user_reg;

  // --------------------------------------------------------------------------
  // Class pick, one cycle ahead of the request
  // --------------------------------------------------------------------------
  // The pick uses the state that the registers will hold in phase 5, and the
  // availability seen in phase 4. A queue only grows between those cycles,
  // because this port is the only reader.
  reg [1:0] uncharged[0:1];
  integer cb;
  integer ce;

  always @(*) begin
    buf_busy_next = buf_busy_reg;
    charged_next  = charged_reg;
    if (charge) charged_next[pin_ptr_reg] = 1'b1;
    if (pin_done) begin
      buf_busy_next[pin_ptr_reg] = 1'b0;
      charged_next[pin_ptr_reg]  = 1'b0;
    end
    if (start) begin
      buf_busy_next[req_ptr_reg] = 1'b1;
      charged_next[req_ptr_reg]  = 1'b0;
    end

    for (cb = 0; cb < 2; cb = cb + 1) begin
      uncharged[cb] = 2'd0;
      for (ce = 0; ce < ENTRIES; ce = ce + 1)
      if (buf_busy_next[ce] && !charged_next[ce] &&
          ((start && ce[0] == req_ptr_reg) ? start_class_reg : buf_class_reg[ce]) == cb[0])
        uncharged[cb] = uncharged[cb] + 1'b1;
    end
  end

  always @(*) begin
    cells_next = cells_reg;
    if (start && !pin_done) cells_next = cells_reg + 1'b1;
    else if (pin_done && !start) cells_next = cells_reg - 1'b1;
  end

  wire high_ok = ob_avail[0] && (credit_next[0] > {{(CREDIT_W - 2) {1'b0}}, uncharged[0]});
  wire low_ok = ob_avail[1] && (credit_next[1] > {{(CREDIT_W - 2) {1'b0}}, uncharged[1]});
  wire low_share = token_next >= TOKEN_SHARE;
  // No request falls in phase 4, so the gap is full in phase 5 when it is
  // full or one short now
  wire gap_ok = (gap_reg == GAP_MIN) || (gap_reg == GAP_MIN - 1'b1);
  wire pick_window = (sc_phase == PHASE_PICK) && gap_ok && (cells_next != CELLS_FULL);
  wire pick = pick_window && (high_ok || low_ok);
  wire pick_low = low_ok && (low_share || !high_ok);

  assign ob_req       = start_reg;
  assign ob_req_class = start_class_reg;

  // --------------------------------------------------------------------------
  // Low-class token counter
  // --------------------------------------------------------------------------
  always @(*) begin
    token_next = token_reg;
    if (slot_start) begin
      if (token_reg + {2'b00, cfg_weight} > TOKEN_CAP) token_next = TOKEN_CAP;
      else token_next = token_reg + {2'b00, cfg_weight};
    end
    if (start && start_class_reg) begin
      if (token_next >= TOKEN_SHARE) token_next = token_next - TOKEN_SHARE;
      else token_next = {TOKEN_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      token_reg       <= {TOKEN_W{1'b0}};
      credit_reg[0]   <= {CREDIT_W{1'b0}};
      credit_reg[1]   <= {CREDIT_W{1'b0}};
      load_reg        <= 1'b0;
      gap_reg         <= GAP_MIN;
      cells_reg       <= {CELLS_W{1'b0}};
      start_reg       <= 1'b0;
      start_class_reg <= 1'b0;
      req_ptr_reg     <= 1'b0;
      wr_ptr_reg      <= 1'b0;
      wr_word_reg     <= {WORD_W{1'b0}};
      rd_ptr_reg      <= 1'b0;
      beat_reg        <= {BEAT_W{1'b0}};
      pin_ptr_reg     <= 1'b0;
      close_reg       <= 1'b1;
      buf_ready_reg   <= {ENTRIES * WORDS{1'b0}};
      buf_bad_reg     <= {ENTRIES{1'b0}};
      buf_class_reg   <= {ENTRIES{1'b0}};
      buf_busy_reg    <= {ENTRIES{1'b0}};
      charged_reg     <= {ENTRIES{1'b0}};
      charge_reg      <= 1'b0;
      evt_valid_reg   <= 1'b0;
      evt_class_reg   <= 1'b0;
      evt_bad_reg     <= 1'b0;
    end else begin
      token_reg     <= token_next;
      credit_reg[0] <= credit_next[0];
      credit_reg[1] <= credit_next[1];
      load_reg      <= cfg_credit_load;
      cells_reg     <= cells_next;
      buf_busy_reg  <= buf_busy_next;
      charged_reg   <= charged_next;

      // Line-rate spacing
      if (start) gap_reg <= {GAP_W{1'b0}};
      else if (gap_reg != GAP_MIN) gap_reg <= gap_reg + 1'b1;

      // Request
      start_reg <= pick;
      if (pick) start_class_reg <= pick_low;
      if (start) begin
        req_ptr_reg                <= !req_ptr_reg;
        buf_class_reg[req_ptr_reg] <= start_class_reg;
      end

      // Word capture
      if (ob_word_valid) begin
        buf_ready_reg[{wr_ptr_reg, wr_word_reg}] <= 1'b1;
        if (ob_word_bad) buf_bad_reg[wr_ptr_reg] <= 1'b1;
        wr_word_reg <= wr_word_reg + 1'b1;
        if (wr_word_reg == WORD_LAST) wr_ptr_reg <= !wr_ptr_reg;
      end

      // Beats into the output register
      charge_reg <= beat_load && first_beat;
      if (beat_load) beat_reg <= beat_reg + 1'b1;
      if (source_done) begin
        rd_ptr_reg <= !rd_ptr_reg;
        buf_ready_reg[{rd_ptr_reg, 2'd0}] <= 1'b0;
        buf_ready_reg[{rd_ptr_reg, 2'd1}] <= 1'b0;
        buf_ready_reg[{rd_ptr_reg, 2'd2}] <= 1'b0;
        buf_ready_reg[{rd_ptr_reg, 2'd3}] <= 1'b0;
        buf_bad_reg[rd_ptr_reg] <= 1'b0;
      end

      // Beats at the pins
      if (close_fire) close_reg <= 1'b0;
      if (pin_done) pin_ptr_reg <= !pin_ptr_reg;

      // Cell events
      evt_valid_reg <= pin_done;
      evt_class_reg <= pin_class;
      evt_bad_reg   <= pin_done && out_user_reg;
    end
  end

  always @(posedge clk) begin
    if (cfg_credit_load) load_value_reg <= cfg_credit_value;
  end

  // --------------------------------------------------------------------------
  // Cell buffer data
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (ob_word_valid) buf_data_reg[{wr_ptr_reg, wr_word_reg}] <= ob_word;
  end

  assign evt_valid = evt_valid_reg;
  assign evt_class = evt_class_reg;
  assign evt_bad   = evt_bad_reg;

endmodule
