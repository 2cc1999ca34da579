// ============================================================================
// jx_group_table.v : multicast group table with shadow and commit
// ============================================================================

`include "jx_defs.vh"

module jx_group_table (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase_next,
    input wire                   sc_second_next,

    // Lookups, one port each
    input  wire [              `JX_NUM_PORTS-1:0] lk_valid,
    output wire [              `JX_NUM_PORTS-1:0] lk_ready,
    input  wire [  `JX_NUM_PORTS*`JX_GROUP_W-1:0] lk_group,
    output wire [              `JX_NUM_PORTS-1:0] rsp_valid,
    output wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0] rsp_fanout,
    output wire [              `JX_NUM_PORTS-1:0] rsp_uncorr,

    // Software access
    input  wire                     sw_req,
    input  wire                     sw_write,
    input  wire                     sw_active,
    input  wire [  `JX_GROUP_W-1:0] sw_group,
    input  wire [`JX_NUM_PORTS-1:0] sw_wdata,
    output wire                     sw_ack,
    output wire                     sw_err,
    output wire [`JX_NUM_PORTS-1:0] sw_rdata,
    input  wire                     sw_commit,
    output wire                     commit_busy,
    output wire                     init_busy,

    // Error injection and events
    input  wire                            inj_arm,
    input  wire [   `JX_INJ_PATTERN_W-1:0] inj_pattern,
    output wire [  `JX_GT_CORR_CHECKS-1:0] evt_corr_hit,
    output wire [`JX_GT_UNCORR_CHECKS-1:0] evt_uncorr_hit
);

  localparam integer PAT_W = `JX_INJ_PATTERN_W;
  localparam integer P = `JX_NUM_PORTS;
  localparam integer BANKS = 2;
  localparam integer REPLICAS = 2;
  localparam integer RAMS = BANKS * REPLICAS;
  localparam integer RAM_W = $clog2(RAMS);
  localparam integer SW_DEC = REPLICAS;
  localparam integer DECODERS = REPLICAS + 1;
  localparam integer H = P / REPLICAS;
  localparam integer HW = (H > 1) ? $clog2(H) : 1;
  localparam integer GW = `JX_GROUP_W;
  localparam integer DEPTH = `JX_GROUPS;
  localparam integer DW = P;
  localparam integer CW = `JX_SECDED_CHECK_W(DW);
  localparam integer EW = DW + CW;
  localparam integer ADDR_W = GW;
  localparam integer COPY_W = GW + 1;
  localparam integer CORR_CHECKS = `JX_GT_CORR_CHECKS;
  localparam integer UNCORR_CHECKS = `JX_GT_UNCORR_CHECKS;
  localparam integer HLAST = H - 1;
  localparam [HW-1:0] LAST_PICK = HLAST[HW-1:0];

  // Software access states
  localparam [1:0] SW_IDLE = 2'd0;
  localparam [1:0] SW_READ = 2'd1;
  localparam [1:0] SW_ACK = 2'd2;
  localparam [1:0] SW_GAP = 2'd3;

  // --------------------------------------------------------------------------
  // Phase register
  // --------------------------------------------------------------------------
  wire [`JX_PHASE_W-1:0] sc_phase_unused;
  wire                   sc_start;
  wire                   sc_second_unused;
  wire                   slot_start;

  jx_sc_grid u_grid (
      .clk           (clk),
      .rst           (rst),
      .sc_phase_next (sc_phase_next),
      .sc_second_next(sc_second_next),
      .sc_phase      (sc_phase_unused),
      .sc_start      (sc_start),
      .sc_second     (sc_second_unused),
      .slot_start    (slot_start)
  );

  // ==========================================================================
  // Bank state, init and commit
  // ==========================================================================
  reg                 active_reg;
  reg                 init_busy_reg;
  reg  [  ADDR_W-1:0] init_addr_reg;
  reg                 pending_reg;
  reg                 copy_active_reg;
  reg  [  COPY_W-1:0] copy_rd_addr_reg                      [0:REPLICAS-1];
  reg  [REPLICAS-1:0] copy_wr_valid_reg;
  reg  [  ADDR_W-1:0] copy_wr_addr_reg                      [0:REPLICAS-1];
  reg  [REPLICAS-1:0] copy_rd_issue;
  wire                busy = pending_reg || copy_active_reg;

  // A commit swaps the banks on the edge that begins the next SC. The bank
  // register itself turns at the end of that phase 0, so the phase-0 accesses
  // take the new bank from the pending commit.
  wire                swap_now = pending_reg && sc_start;
  wire                active_bank = active_reg ^ swap_now;
  wire [REPLICAS-1:0] copy_done;

  genvar gr;
  generate
    for (gr = 0; gr < REPLICAS; gr = gr + 1) begin : g_copy_done
      assign copy_done[gr] = copy_rd_addr_reg[gr][GW];
    end
  endgenerate

  // ==========================================================================
  // Lookup arbitration, round robin per replica
  // ==========================================================================
  // The grant is chosen one cycle ahead and registered. A request that is
  // waiting and not granted now is still there in the next cycle, because
  // a request holds until it is accepted. Its group is read from the port
  // in the cycle of the grant.
  reg [       P-1:0] used_reg;
  reg [      HW-1:0] rr_ptr_reg [0:REPLICAS-1];
  reg [       P-1:0] grant_reg;
  reg [REPLICAS-1:0] issue_reg;
  reg [      HW-1:0] pick_reg   [0:REPLICAS-1];
  reg [       P-1:0] grant_next;
  reg [REPLICAS-1:0] issue_next;
  reg [      HW-1:0] pick_next  [0:REPLICAS-1];
  reg [       P-1:0] grant;
  reg [REPLICAS-1:0] lk_issue;
  reg [      HW-1:0] lk_pick    [0:REPLICAS-1];
  reg [      GW-1:0] lk_addr    [0:REPLICAS-1];
  reg [       H-1:0] eligible;
  reg [       H-1:0] upper;
  reg                found;

  always @* begin : arbiter
    integer r;
    integer j;
    grant_next = {P{1'b0}};
    for (r = 0; r < REPLICAS; r = r + 1) begin
      for (j = 0; j < H; j = j + 1) begin
        eligible[j] = lk_valid[r*H+j] && !grant_reg[r*H+j] && !(used_reg[r*H+j] && !slot_start)
            && !init_busy_reg;
        upper[j] = eligible[j] && (j >= {{(32 - HW) {1'b0}}, rr_ptr_reg[r]});
      end
      pick_next[r] = {HW{1'b0}};
      found        = 1'b0;
      for (j = H - 1; j >= 0; j = j - 1) begin
        if (eligible[j]) begin
          pick_next[r] = j[HW-1:0];
          found        = 1'b1;
        end
      end
      for (j = H - 1; j >= 0; j = j - 1) begin
        if (upper[j]) pick_next[r] = j[HW-1:0];
      end
      issue_next[r] = found;
      if (found) grant_next[{r[0], pick_next[r]}] = 1'b1;
    end
  end

  always @* begin : issue
    integer r;
    grant = grant_reg;
    for (r = 0; r < REPLICAS; r = r + 1) begin
      lk_issue[r] = issue_reg[r];
      lk_pick[r]  = pick_reg[r];
      lk_addr[r]  = lk_group[{r[0], pick_reg[r]}*GW+:GW];
    end
  end

  assign lk_ready = grant;

  always @(posedge clk) begin : pointers
    integer r;
    if (rst) begin
      used_reg  <= {P{1'b0}};
      grant_reg <= {P{1'b0}};
      issue_reg <= {REPLICAS{1'b0}};
      for (r = 0; r < REPLICAS; r = r + 1) rr_ptr_reg[r] <= {HW{1'b0}};
    end else begin
      used_reg  <= slot_start ? grant : (used_reg | grant);
      grant_reg <= grant_next;
      issue_reg <= issue_next;
      for (r = 0; r < REPLICAS; r = r + 1) begin
        if (issue_next[r]) begin
          rr_ptr_reg[r] <= (pick_next[r] == LAST_PICK) ? {HW{1'b0}} : pick_next[r] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : picks
    integer r;
    for (r = 0; r < REPLICAS; r = r + 1) pick_reg[r] <= pick_next[r];
  end

  // ==========================================================================
  // Software access
  // ==========================================================================
  reg  [         1:0] sw_state_reg;
  reg                 sw_err_reg;
  reg  [      DW-1:0] sw_rdata_reg;
  reg                 sw_rd_rep_reg;
  reg                 inj_armed_reg;

  wire                sw_idle = (sw_state_reg == SW_IDLE);
  wire                sw_rd_req = sw_idle && sw_req && !sw_write && !init_busy_reg;
  wire                sw_rd_bank = sw_active ? active_bank : !active_bank;
  wire                sw_rd_shadow = sw_rd_req && !sw_active;
  wire                sw_wr_req = sw_idle && sw_req && sw_write;
  wire                sw_wr_issue = sw_wr_req && !busy && !init_busy_reg;
  wire                sw_refuse = sw_wr_req && (busy || init_busy_reg);
  reg  [REPLICAS-1:0] rep_free;
  reg                 sw_rd_issue;
  reg                 sw_rd_rep;

  always @* begin : replica_free
    integer r;
    for (r = 0; r < REPLICAS; r = r + 1) begin
      rep_free[r] = sw_active ? !lk_issue[r] : !copy_wr_valid_reg[r];
    end
    sw_rd_issue = sw_rd_req && (rep_free != {REPLICAS{1'b0}});
    sw_rd_rep   = !rep_free[0];
  end

  // Shadow write codeword with injected flips
  wire [CW-1:0] sw_check;
  wire [EW-1:0] sw_flip;

  jx_secded_enc #(
      .DATA_W(DW)
  ) u_sw_enc (
      .data_in  (sw_wdata),
      .check_out(sw_check)
  );

  assign sw_flip = inj_armed_reg ? {{(EW - PAT_W) {1'b0}}, inj_pattern} : {EW{1'b0}};

  wire [EW-1:0] sw_code = {sw_check, sw_wdata} ^ sw_flip;

  always @(posedge clk) begin
    if (rst) inj_armed_reg <= 1'b0;
    else if (sw_wr_issue) inj_armed_reg <= inj_arm;
    else inj_armed_reg <= inj_armed_reg || inj_arm;
  end

  // ==========================================================================
  // Copy reads, lowest priority on the active bank
  // ==========================================================================
  always @* begin : copy_issue
    integer r;
    for (r = 0; r < REPLICAS; r = r + 1) begin
      copy_rd_issue[r] = copy_active_reg && !copy_done[r] && !lk_issue[r]
          && !(sw_rd_issue && sw_active && (sw_rd_rep == r[0]));
    end
    // A waiting shadow read takes replica 0 in the next cycle
    if (sw_rd_shadow && !sw_rd_issue) copy_rd_issue[0] = 1'b0;
  end

  // ==========================================================================
  // RAM ports, bank b replica r at index b * REPLICAS + r
  // ==========================================================================
  reg  [  RAMS-1:0] ram_ce;
  reg  [  RAMS-1:0] ram_we;
  reg  [ADDR_W-1:0] ram_addr       [0:RAMS-1];
  reg  [    EW-1:0] ram_wdata      [0:RAMS-1];
  wire [    EW-1:0] ram_rdata      [0:RAMS-1];

  // Access sources per RAM, checked one-hot by the bound checker
  reg  [  RAMS-1:0] src_init;
  reg  [  RAMS-1:0] src_lookup;
  reg  [  RAMS-1:0] src_sw_read;
  reg  [  RAMS-1:0] src_sw_write;
  reg  [  RAMS-1:0] src_copy_read;
  reg  [  RAMS-1:0] src_copy_write;

  wire [    CW-1:0] zero_check;

  jx_secded_enc #(
      .DATA_W(DW)
  ) u_zero_enc (
      .data_in  ({DW{1'b0}}),
      .check_out(zero_check)
  );

  always @* begin : ram_ports
    integer b;
    integer r;
    reg [RAM_W-1:0] k;
    for (b = 0; b < BANKS; b = b + 1) begin
      for (r = 0; r < REPLICAS; r = r + 1) begin
        k                 = {b[0], r[0]};
        src_init[k]       = init_busy_reg;
        src_lookup[k]     = !init_busy_reg && (b[0] == active_bank) && lk_issue[r];
        src_sw_read[k]    = sw_rd_issue && (b[0] == sw_rd_bank) && (r[0] == sw_rd_rep);
        src_sw_write[k]   = sw_wr_issue && (b[0] != active_bank);
        src_copy_read[k]  = (b[0] == active_bank) && copy_rd_issue[r];
        src_copy_write[k] = (b[0] != active_bank) && copy_wr_valid_reg[r];

        ram_ce[k]         = 1'b0;
        ram_we[k]         = 1'b0;
        ram_addr[k]       = {ADDR_W{1'b0}};
        ram_wdata[k]      = sw_code;
        if (src_init[k]) begin
          ram_ce[k]    = 1'b1;
          ram_we[k]    = 1'b1;
          ram_addr[k]  = init_addr_reg;
          ram_wdata[k] = {zero_check, {DW{1'b0}}};
        end else if (src_lookup[k]) begin
          ram_ce[k]   = 1'b1;
          ram_addr[k] = lk_addr[r];
        end else if (src_sw_write[k]) begin
          ram_ce[k]   = 1'b1;
          ram_we[k]   = 1'b1;
          ram_addr[k] = sw_group;
        end else if (src_copy_write[k]) begin
          ram_ce[k]    = 1'b1;
          ram_we[k]    = 1'b1;
          ram_addr[k]  = copy_wr_addr_reg[r];
          ram_wdata[k] = ram_rdata[{!b[0], r[0]}];
        end else if (src_sw_read[k]) begin
          ram_ce[k]   = 1'b1;
          ram_addr[k] = sw_group;
        end else if (src_copy_read[k]) begin
          ram_ce[k]   = 1'b1;
          ram_addr[k] = copy_rd_addr_reg[r][GW-1:0];
        end
      end
    end
  end

  genvar gk;
  generate
    for (gk = 0; gk < RAMS; gk = gk + 1) begin : g_ram
      jx_sp_ram #(
          .DEPTH(DEPTH),
          .WIDTH(EW)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce[gk]),
          .we   (ram_we[gk]),
          .addr (ram_addr[gk]),
          .wdata(ram_wdata[gk]),
          .rdata(ram_rdata[gk])
      );
    end
  endgenerate

  // ==========================================================================
  // Read tags and decode
  // ==========================================================================
  // A lookup and a software read can use the two banks of one replica in the
  // same cycle, so the software read has its own decoder.
  reg  [REPLICAS-1:0] lk_rd_valid_reg;
  reg  [      HW-1:0] lk_rd_pick_reg  [0:REPLICAS-1];
  reg  [REPLICAS-1:0] lk_bank_reg;
  reg                 sw_bank_reg;
  wire [      DW-1:0] dec_data        [0:DECODERS-1];
  wire [DECODERS-1:0] dec_corr;
  wire [DECODERS-1:0] dec_uncorr;
  wire [      EW-1:0] dec_code        [0:DECODERS-1];

  genvar gd;
  generate
    for (gd = 0; gd < REPLICAS; gd = gd + 1) begin : g_lk_code
      assign dec_code[gd] = ram_rdata[lk_bank_reg[gd]*REPLICAS+gd];
    end
  endgenerate

  assign dec_code[SW_DEC] = ram_rdata[{sw_bank_reg, sw_rd_rep_reg}];

  generate
    for (gd = 0; gd < DECODERS; gd = gd + 1) begin : g_dec
      wire [CW-1:0] unused_check;

      jx_secded_dec #(
          .DATA_W(DW)
      ) u_dec (
          .data_in   (dec_code[gd][DW-1:0]),
          .check_in  (dec_code[gd][EW-1:DW]),
          .data_out  (dec_data[gd]),
          .check_out (unused_check),
          .err_corr  (dec_corr[gd]),
          .err_uncorr(dec_uncorr[gd])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) lk_rd_valid_reg <= {REPLICAS{1'b0}};
    else lk_rd_valid_reg <= lk_issue & {REPLICAS{!init_busy_reg}};
  end

  always @(posedge clk) begin : read_tags
    integer r;
    if (rst) begin
      lk_bank_reg   <= {REPLICAS{1'b0}};
      sw_bank_reg   <= 1'b0;
      sw_rd_rep_reg <= 1'b0;
      for (r = 0; r < REPLICAS; r = r + 1) lk_rd_pick_reg[r] <= {HW{1'b0}};
    end else begin
      for (r = 0; r < REPLICAS; r = r + 1) begin
        lk_rd_pick_reg[r] <= lk_pick[r];
        if (lk_issue[r]) lk_bank_reg[r] <= active_bank;
      end
      if (sw_rd_issue) begin
        sw_bank_reg   <= sw_rd_bank;
        sw_rd_rep_reg <= sw_rd_rep;
      end
    end
  end

  // ==========================================================================
  // Lookup responses
  // ==========================================================================
  reg [ P-1:0] rsp_valid_reg;
  reg [DW-1:0] rsp_data_reg   [0:REPLICAS-1];
  reg [REPLICAS-1:0] rsp_uncorr_reg;

  always @(posedge clk) begin : responses
    integer r;
    if (rst) begin
      rsp_valid_reg <= {P{1'b0}};
    end else begin
      rsp_valid_reg <= {P{1'b0}};
      for (r = 0; r < REPLICAS; r = r + 1) begin
        if (lk_rd_valid_reg[r]) rsp_valid_reg[{r[0], lk_rd_pick_reg[r]}] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : response_data
    integer r;
    for (r = 0; r < REPLICAS; r = r + 1) begin
      if (lk_rd_valid_reg[r]) begin
        rsp_data_reg[r]   <= dec_data[r];
        rsp_uncorr_reg[r] <= dec_uncorr[r];
      end
    end
  end

  genvar gp;
  generate
    for (gp = 0; gp < P; gp = gp + 1) begin : g_rsp
      assign rsp_fanout[gp*P+:P] = rsp_data_reg[gp/H];
      assign rsp_uncorr[gp]      = rsp_uncorr_reg[gp/H];
    end
  endgenerate

  assign rsp_valid = rsp_valid_reg;

  // ==========================================================================
  // Software access state
  // ==========================================================================
  always @(posedge clk) begin
    if (rst) begin
      sw_state_reg <= SW_IDLE;
      sw_err_reg   <= 1'b0;
    end else begin
      case (sw_state_reg)
        SW_IDLE: begin
          if (sw_wr_issue || sw_refuse) begin
            sw_state_reg <= SW_ACK;
            sw_err_reg   <= sw_refuse;
          end else if (sw_rd_issue) begin
            sw_state_reg <= SW_READ;
            sw_err_reg   <= 1'b0;
          end
        end
        SW_READ: sw_state_reg <= SW_ACK;
        SW_ACK:  sw_state_reg <= SW_GAP;
        default: sw_state_reg <= SW_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (sw_state_reg == SW_READ) sw_rdata_reg <= dec_data[SW_DEC];
  end

  assign sw_ack   = (sw_state_reg == SW_ACK);
  assign sw_err   = sw_ack && sw_err_reg;
  assign sw_rdata = sw_rdata_reg;

  // ==========================================================================
  // Init, commit and copy
  // ==========================================================================
  always @(posedge clk) begin : commit
    integer r;
    if (rst) begin
      active_reg      <= 1'b0;
      init_busy_reg   <= 1'b1;
      init_addr_reg   <= {ADDR_W{1'b0}};
      pending_reg     <= 1'b0;
      copy_active_reg <= 1'b0;
      for (r = 0; r < REPLICAS; r = r + 1) copy_rd_addr_reg[r] <= {COPY_W{1'b0}};
      copy_wr_valid_reg <= {REPLICAS{1'b0}};
    end else begin
      if (init_busy_reg) begin
        init_addr_reg <= init_addr_reg + 1'b1;
        if (init_addr_reg == DEPTH[ADDR_W-1:0] - 1'b1) init_busy_reg <= 1'b0;
      end

      if (sw_commit && !busy && !init_busy_reg) pending_reg <= 1'b1;

      if (swap_now) begin
        pending_reg     <= 1'b0;
        active_reg      <= !active_reg;
        copy_active_reg <= 1'b1;
        for (r = 0; r < REPLICAS; r = r + 1) copy_rd_addr_reg[r] <= {COPY_W{1'b0}};
      end else begin
        for (r = 0; r < REPLICAS; r = r + 1) begin
          if (copy_rd_issue[r]) copy_rd_addr_reg[r] <= copy_rd_addr_reg[r] + 1'b1;
        end
        if (copy_active_reg && (copy_done == {REPLICAS{1'b1}}) && (copy_wr_valid_reg == {REPLICAS{1'b0}})) begin
          copy_active_reg <= 1'b0;
        end
      end

      copy_wr_valid_reg <= copy_rd_issue;
    end
  end

  always @(posedge clk) begin : copy_address
    integer r;
    for (r = 0; r < REPLICAS; r = r + 1) begin
      if (rst) copy_wr_addr_reg[r] <= {ADDR_W{1'b0}};
      else if (copy_rd_issue[r]) copy_wr_addr_reg[r] <= copy_rd_addr_reg[r][GW-1:0];
    end
  end

  assign commit_busy = busy;
  assign init_busy   = init_busy_reg;

  // ==========================================================================
  // ECC events
  // ==========================================================================
  // Two lookups and a software read can each find an error in one cycle,
  // and each has its own flag
  reg [  CORR_CHECKS-1:0] new_corr;
  reg [UNCORR_CHECKS-1:0] new_uncorr;
  reg [  CORR_CHECKS-1:0] corr_hit_reg;
  reg [UNCORR_CHECKS-1:0] uncorr_hit_reg;

  always @* begin : ecc_sources
    integer r;
    for (r = 0; r < REPLICAS; r = r + 1) begin
      new_corr[r]   = lk_rd_valid_reg[r] && dec_corr[r];
      new_uncorr[r] = lk_rd_valid_reg[r] && dec_uncorr[r];
    end
    new_corr[SW_DEC]   = (sw_state_reg == SW_READ) && dec_corr[SW_DEC];
    new_uncorr[SW_DEC] = (sw_state_reg == SW_READ) && dec_uncorr[SW_DEC];
  end

  always @(posedge clk) begin
    if (rst) begin
      corr_hit_reg   <= {CORR_CHECKS{1'b0}};
      uncorr_hit_reg <= {UNCORR_CHECKS{1'b0}};
    end else begin
      corr_hit_reg   <= new_corr;
      uncorr_hit_reg <= new_uncorr;
    end
  end

  assign evt_corr_hit   = corr_hit_reg;
  assign evt_uncorr_hit = uncorr_hit_reg;

endmodule
