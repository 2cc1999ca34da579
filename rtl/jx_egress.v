// ============================================================================
// jx_egress.v : egress scheduler, downstream credits and AXI source
// ============================================================================

`include "jx_defs.vh"

module jx_egress (
    input wire                   clk,
    input wire                   rst,
    input wire                   slot_start,
    input wire [`JX_PHASE_W-1:0] sc_phase,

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
  localparam integer WORDS = `JX_WORDS;
  localparam [TOKEN_W-1:0] TOKEN_SHARE = 10'd256;
  localparam [TOKEN_W-1:0] TOKEN_CAP = 10'd512;
  localparam [GAP_W-1:0] GAP_MIN = 4'd11;
  localparam [`JX_PHASE_W-1:0] PHASE_REQ = 3'd5;
  localparam [BEAT_W-1:0] BEAT_LAST = 3'd7;
  localparam [CREDIT_W-1:0] CREDIT_MAX = 8'hff;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [TOKEN_W-1:0] token_reg;
  reg [TOKEN_W-1:0] token_next;
  reg [CREDIT_W-1:0] credit_reg[0:1];
  reg [CREDIT_W-1:0] credit_next[0:1];
  reg [GAP_W-1:0] gap_reg;
  reg [1:0] cells_reg;
  reg req_ptr_reg;
  reg wr_ptr_reg;
  reg [1:0] wr_word_reg;
  reg rd_ptr_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg close_reg;
  reg [`JX_DATA_W-1:0] buf_data_reg[0:ENTRIES*WORDS-1];
  reg [ENTRIES*WORDS-1:0] buf_ready_reg;
  reg [ENTRIES-1:0] buf_bad_reg;
  reg [ENTRIES-1:0] buf_class_reg;
  reg [ENTRIES-1:0] buf_busy_reg;
  reg charged_reg;
  reg evt_valid_reg;
  reg evt_class_reg;
  reg evt_bad_reg;

  // --------------------------------------------------------------------------
  // Credits seen this cycle
  // --------------------------------------------------------------------------
  // A cell takes its credit when its first beat is first presented, so the
  // count behind a reload is the one seen at the pins. Cells fetched but not
  // yet presented are held against the count at the next fetch.
  reg [CREDIT_W-1:0] credit_base[0:1];
  reg [1:0] uncharged[0:1];
  integer cb;
  integer ce;

  always @(*) begin
    for (cb = 0; cb < 2; cb = cb + 1) begin
      credit_base[cb] = cfg_credit_load ? cfg_credit_value[cb*CREDIT_W+:CREDIT_W] : credit_reg[cb];
      uncharged[cb]   = 2'd0;
      for (ce = 0; ce < ENTRIES; ce = ce + 1)
      if (buf_busy_reg[ce] && (buf_class_reg[ce] == cb[0]) &&
          !(charged_reg && (ce[0] == rd_ptr_reg)))
        uncharged[cb] = uncharged[cb] + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Class pick
  // --------------------------------------------------------------------------
  wire high_ok = ob_avail[0] && (credit_reg[0] > {{(CREDIT_W - 2) {1'b0}}, uncharged[0]});
  wire low_ok = ob_avail[1] && (credit_reg[1] > {{(CREDIT_W - 2) {1'b0}}, uncharged[1]});
  wire low_share = token_reg >= TOKEN_SHARE;
  wire start_window = (sc_phase == PHASE_REQ) && (gap_reg == GAP_MIN) && (cells_reg != 2'd2);
  wire pick_low = low_ok && (low_share || !high_ok);
  wire start = !rst && start_window && (high_ok || low_ok);
  wire start_class = pick_low;

  assign ob_req       = start;
  assign ob_req_class = start_class;

  // --------------------------------------------------------------------------
  // Low-class token counter
  // --------------------------------------------------------------------------
  always @(*) begin
    token_next = token_reg;
    if (slot_start) begin
      if (token_reg + {2'b00, cfg_weight} > TOKEN_CAP) token_next = TOKEN_CAP;
      else token_next = token_reg + {2'b00, cfg_weight};
    end
    if (start && start_class) begin
      if (token_next >= TOKEN_SHARE) token_next = token_next - TOKEN_SHARE;
      else token_next = {TOKEN_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Beat handshake
  // --------------------------------------------------------------------------
  wire [1:0] beat_word = beat_reg[BEAT_W-1:1];
  wire cell_valid = buf_ready_reg[{rd_ptr_reg, beat_word}];
  wire [`JX_DATA_W-1:0] cell_word = buf_data_reg[{rd_ptr_reg, beat_word}];
  wire head_class = buf_class_reg[rd_ptr_reg];
  wire first_beat = (beat_reg == {BEAT_W{1'b0}});
  wire head_credit = credit_base[head_class] != {CREDIT_W{1'b0}};
  wire head_allowed = !first_beat || charged_reg || head_credit;
  wire charge = !rst && !close_reg && cell_valid && first_beat && !charged_reg && head_credit;
  wire beat_fire = m_axis_tready && !close_reg && cell_valid && head_allowed;
  wire cell_done = beat_fire && (beat_reg == BEAT_LAST);
  wire close_fire = m_axis_tready && close_reg;

  assign m_axis_tvalid = !rst && (close_reg || (cell_valid && head_allowed));
  assign m_axis_tdata  = close_reg ? {`JX_AXI_W{1'b0}} :
      (beat_reg[0] ? cell_word[`JX_DATA_W-1:`JX_AXI_W] : cell_word[`JX_AXI_W-1:0]);
  assign m_axis_tlast = close_reg || (beat_reg == BEAT_LAST);
  assign m_axis_tuser = close_reg || ((beat_reg == BEAT_LAST) && buf_bad_reg[rd_ptr_reg]);

  // --------------------------------------------------------------------------
  // Downstream credits
  // --------------------------------------------------------------------------
  // A load, a return and a charge in one cycle give the load value plus one
  // minus one. A return at the maximum is lost.
  integer cc;
  always @(*) begin
    for (cc = 0; cc < 2; cc = cc + 1) begin
      credit_next[cc] = credit_base[cc];
      if (credit_return[cc] && credit_next[cc] != CREDIT_MAX)
        credit_next[cc] = credit_next[cc] + 1'b1;
      if (charge && (head_class == cc[0])) credit_next[cc] = credit_next[cc] - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      token_reg     <= {TOKEN_W{1'b0}};
      credit_reg[0] <= {CREDIT_W{1'b0}};
      credit_reg[1] <= {CREDIT_W{1'b0}};
      gap_reg       <= GAP_MIN;
      cells_reg     <= 2'd0;
      req_ptr_reg   <= 1'b0;
      wr_ptr_reg    <= 1'b0;
      wr_word_reg   <= 2'd0;
      rd_ptr_reg    <= 1'b0;
      beat_reg      <= {BEAT_W{1'b0}};
      close_reg     <= 1'b1;
      buf_ready_reg <= {ENTRIES * WORDS{1'b0}};
      buf_bad_reg   <= {ENTRIES{1'b0}};
      buf_class_reg <= {ENTRIES{1'b0}};
      buf_busy_reg  <= {ENTRIES{1'b0}};
      charged_reg   <= 1'b0;
      evt_valid_reg <= 1'b0;
      evt_class_reg <= 1'b0;
      evt_bad_reg   <= 1'b0;
    end else begin
      token_reg     <= token_next;
      credit_reg[0] <= credit_next[0];
      credit_reg[1] <= credit_next[1];

      // Line-rate spacing
      if (start) gap_reg <= {GAP_W{1'b0}};
      else if (gap_reg != GAP_MIN) gap_reg <= gap_reg + 1'b1;

      // Cell buffer occupancy
      if (start && !cell_done) cells_reg <= cells_reg + 1'b1;
      else if (cell_done && !start) cells_reg <= cells_reg - 1'b1;
      if (start) begin
        req_ptr_reg                <= !req_ptr_reg;
        buf_class_reg[req_ptr_reg] <= start_class;
        buf_busy_reg[req_ptr_reg]  <= 1'b1;
      end
      if (charge) charged_reg <= 1'b1;

      // Word capture
      if (ob_word_valid) begin
        buf_ready_reg[{wr_ptr_reg, wr_word_reg}] <= 1'b1;
        if (ob_word_bad) buf_bad_reg[wr_ptr_reg] <= 1'b1;
        wr_word_reg <= wr_word_reg + 1'b1;
        if (wr_word_reg == 2'd3) wr_ptr_reg <= !wr_ptr_reg;
      end

      // Beat out
      if (close_fire) close_reg <= 1'b0;
      if (beat_fire) beat_reg <= beat_reg + 1'b1;
      if (cell_done) begin
        rd_ptr_reg <= !rd_ptr_reg;
        charged_reg <= 1'b0;
        buf_busy_reg[rd_ptr_reg] <= 1'b0;
        buf_ready_reg[{rd_ptr_reg, 2'd0}] <= 1'b0;
        buf_ready_reg[{rd_ptr_reg, 2'd1}] <= 1'b0;
        buf_ready_reg[{rd_ptr_reg, 2'd2}] <= 1'b0;
        buf_ready_reg[{rd_ptr_reg, 2'd3}] <= 1'b0;
        buf_bad_reg[rd_ptr_reg] <= 1'b0;
      end

      // Cell events
      evt_valid_reg <= cell_done;
      evt_class_reg <= buf_class_reg[rd_ptr_reg];
      evt_bad_reg   <= cell_done && buf_bad_reg[rd_ptr_reg];
    end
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
