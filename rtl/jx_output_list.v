// ============================================================================
// jx_output_list.v : output buffer class queues, links and free list
// ============================================================================

`include "jx_defs.vh"

module jx_output_list (
    input wire                   clk,
    input wire                   rst,
    input wire [`JX_PHASE_W-1:0] sc_phase,

    // Slot allocation
    input  wire                  alloc,
    output wire                  alloc_ready,
    output wire [`JX_CELL_W-1:0] alloc_slot,

    // Slot returns, at most one per cycle
    input wire                  free_valid,
    input wire [`JX_CELL_W-1:0] free_slot,

    // Appends to a class queue
    input wire                  app_valid,
    input wire                  app_class,
    input wire [`JX_CELL_W-1:0] app_slot,

    // Egress requests
    input  wire                  eg_req,
    input  wire                  eg_req_class,
    output wire                  pop_valid,
    output wire [`JX_CELL_W-1:0] pop_slot,
    output wire [           1:0] queue_avail,

    // Error injection and list errors
    input  wire                         inj_link_armed,
    input  wire                         inj_free_armed,
    input  wire [`JX_INJ_PATTERN_W-1:0] inj_pattern,
    output wire                         link_write,
    output wire                         ecc_corr,
    output wire                         ecc_uncorr
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam integer CELLS = `JX_CELLS;
  localparam integer CW = `JX_CELL_W;
  localparam integer NW = `JX_CELL_CNT_W;
  localparam integer PAT_W = `JX_INJ_PATTERN_W;
  localparam integer CHECK_W = `JX_SECDED_CHECK_W(CW);
  localparam integer CODE_W = CW + CHECK_W;
  localparam [`JX_PHASE_W-1:0] PHASE_RING_READ = 3'd4;
  localparam [`JX_PHASE_W-1:0] PHASE_REQ = 3'd5;
  localparam [NW-1:0] COUNT_ONE = 1;

  // Injection flips code bits 7:0 of the next write of an armed array
  wire [CODE_W-1:0] inj_mask = {{(CODE_W - PAT_W) {1'b0}}, inj_pattern};

  // ==========================================================================
  // Class queues
  // ==========================================================================
  reg  [    CW-1:0] head_reg                                            [0:1];
  reg  [    CW-1:0] tail_reg                                            [0:1];
  reg  [    NW-1:0] count_reg                                           [0:1];
  reg               link_load_reg;
  reg               link_class_reg;
  reg               link_bypass_reg;
  reg  [    CW-1:0] link_bypass_slot_reg;

  wire [    NW-1:0] req_count = count_reg[eg_req_class];
  wire [    NW-1:0] app_count = count_reg[app_class];
  wire [    CW-1:0] link_next;
  wire              link_corr;
  wire              link_uncorr;

  assign pop_valid = eg_req && (sc_phase == PHASE_REQ) && (req_count != {NW{1'b0}});
  assign pop_slot = head_reg[eg_req_class];
  assign queue_avail = {count_reg[1] != {NW{1'b0}}, count_reg[0] != {NW{1'b0}}};

  // The link of the head is read as the head leaves, and the new head is
  // loaded one cycle later. Pops are an SC apart, and an append finds a
  // nonempty queue in that cycle, so nothing reads the head meanwhile.
  wire link_take = pop_valid && (req_count[NW-1:1] != {(NW - 1) {1'b0}});
  // A tail that leaves in the same cycle takes no link
  assign link_write = app_valid && (app_count != {NW{1'b0}}) &&
      !(pop_valid && eg_req_class == app_class && app_count == COUNT_ONE);

  // A sound list never reads the entry it writes. After an uncorrectable
  // entry it may, so the RAM read is then dropped and the write data used.
  wire link_hit = link_write && (tail_reg[app_class] == pop_slot);
  wire link_read = link_take && !link_hit;
  wire [CW-1:0] link_head = link_bypass_reg ? link_bypass_slot_reg : link_next;

  // The next values of the counters and pointers are kept as nets of their
  // own, so that synthesis applies the reset after them. Folded into the
  // count logic, the reset can reach a flop only through Q & ~Q, which stays
  // X in a netlist simulation that starts from an unknown state.
  (* keep *)
  reg [2*NW-1:0] count_next;
  reg app_one;
  reg pop_one;
  integer qn;

  always @(*) begin
    for (qn = 0; qn < 2; qn = qn + 1) begin
      app_one = app_valid && app_class == qn[0];
      pop_one = pop_valid && eg_req_class == qn[0];
      count_next[qn*NW+:NW] = count_reg[qn] + {{(NW - 1) {pop_one && !app_one}}, app_one != pop_one};
    end
  end

  integer qc;
  always @(posedge clk) begin
    if (rst) begin
      count_reg[0]  <= {NW{1'b0}};
      count_reg[1]  <= {NW{1'b0}};
      link_load_reg <= 1'b0;
    end else begin
      count_reg[0]  <= count_next[0+:NW];
      count_reg[1]  <= count_next[NW+:NW];
      link_load_reg <= link_take;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      link_class_reg  <= 1'b0;
      link_bypass_reg <= 1'b0;
      for (qc = 0; qc < 2; qc = qc + 1) begin
        head_reg[qc] <= {CW{1'b0}};
        tail_reg[qc] <= {CW{1'b0}};
      end
    end else begin
      if (link_take) begin
        link_class_reg  <= eg_req_class;
        link_bypass_reg <= link_hit;
      end
      for (qc = 0; qc < 2; qc = qc + 1) begin
        if (app_valid && app_class == qc[0]) begin
          tail_reg[qc] <= app_slot;
          if (count_reg[qc] == {NW{1'b0}}) head_reg[qc] <= app_slot;
        end
        if (pop_valid && eg_req_class == qc[0] && count_reg[qc] == COUNT_ONE) head_reg[qc] <= app_slot;
        if (link_load_reg && link_class_reg == qc[0]) head_reg[qc] <= link_head;
      end
    end
  end

  always @(posedge clk) begin
    if (link_take) link_bypass_slot_reg <= app_slot;
  end

  // Link array
  wire [CHECK_W-1:0] link_check;
  wire [ CODE_W-1:0] link_wdata = {link_check, app_slot} ^ (inj_link_armed ? inj_mask : {CODE_W{1'b0}});
  wire [CODE_W-1:0] link_rdata;
  // Check bits of a corrected entry are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHECK_W-1:0] link_check_fixed;
  /* verilator lint_on UNUSEDSIGNAL */

  jx_secded_enc #(
      .DATA_W(CW)
  ) u_link_enc (
      .data_in  (app_slot),
      .check_out(link_check)
  );

  jx_tp_ram #(
      .DEPTH(CELLS),
      .WIDTH(CODE_W)
  ) u_link (
      .clk  (clk),
      .re   (link_read),
      .raddr(pop_slot),
      .rdata(link_rdata),
      .we   (link_write),
      .waddr(tail_reg[app_class]),
      .wdata(link_wdata)
  );

  jx_secded_dec #(
      .DATA_W(CW)
  ) u_link_dec (
      .data_in   (link_rdata[CW-1:0]),
      .check_in  (link_rdata[CODE_W-1:CW]),
      .data_out  (link_next),
      .check_out (link_check_fixed),
      .err_corr  (link_corr),
      .err_uncorr(link_uncorr)
  );

  // ==========================================================================
  // Free list
  // ==========================================================================
  // A counter hands out slots 0 to 127 after a reset, and from then on every
  // slot comes from the head of the free ring. The head entry is read in
  // phase 4 into the spare register, ahead of the allocation in phase 0.
  reg [NW-1:0] fill_reg;
  reg [NW-1:0] ring_wr_reg;
  reg [NW-1:0] ring_rd_reg;
  reg spare_valid_reg;
  reg spare_load_reg;
  reg [CW-1:0] spare_reg;
  reg ring_bypass_reg;
  reg [CW-1:0] ring_bypass_slot_reg;
  wire [CW-1:0] free_next;
  wire free_corr;
  wire free_uncorr;

  wire fill_done = fill_reg[NW-1];
  wire ring_empty = (ring_wr_reg == ring_rd_reg);
  wire ring_take = fill_done && !spare_valid_reg && !ring_empty && (sc_phase == PHASE_RING_READ);
  // Only a list broken by an uncorrectable entry overfills the ring
  wire ring_hit = free_valid && (ring_wr_reg[CW-1:0] == ring_rd_reg[CW-1:0]);
  wire ring_read = ring_take && !ring_hit;

  assign alloc_ready = !fill_done || spare_valid_reg;
  assign alloc_slot  = fill_done ? spare_reg : fill_reg[CW-1:0];

  (* keep *)
  wire [NW-1:0] fill_next = fill_reg + {{(NW - 1) {1'b0}}, alloc && !fill_done};
  (* keep *)
  wire [NW-1:0] ring_wr_next = ring_wr_reg + {{(NW - 1) {1'b0}}, free_valid};
  (* keep *)
  wire [NW-1:0] ring_rd_next = ring_rd_reg + {{(NW - 1) {1'b0}}, ring_take};
  (* keep *)
  wire spare_valid_next = spare_load_reg || (spare_valid_reg && !(alloc && fill_done));

  always @(posedge clk) begin
    if (rst) begin
      fill_reg        <= {NW{1'b0}};
      ring_wr_reg     <= {NW{1'b0}};
      ring_rd_reg     <= {NW{1'b0}};
      spare_valid_reg <= 1'b0;
      spare_load_reg  <= 1'b0;
    end else begin
      fill_reg        <= fill_next;
      ring_wr_reg     <= ring_wr_next;
      ring_rd_reg     <= ring_rd_next;
      spare_valid_reg <= spare_valid_next;
      spare_load_reg  <= ring_take;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ring_bypass_reg <= 1'b0;
      spare_reg       <= {CW{1'b0}};
    end else begin
      if (ring_take) ring_bypass_reg <= ring_hit;
      if (spare_load_reg) spare_reg <= ring_bypass_reg ? ring_bypass_slot_reg : free_next;
    end
  end

  always @(posedge clk) begin
    if (ring_take) ring_bypass_slot_reg <= free_slot;
  end

  // Free ring
  wire [CHECK_W-1:0] free_check;
  wire [ CODE_W-1:0] free_wdata = {free_check, free_slot} ^ (inj_free_armed ? inj_mask : {CODE_W{1'b0}});
  wire [CODE_W-1:0] free_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHECK_W-1:0] free_check_fixed;
  /* verilator lint_on UNUSEDSIGNAL */

  jx_secded_enc #(
      .DATA_W(CW)
  ) u_free_enc (
      .data_in  (free_slot),
      .check_out(free_check)
  );

  jx_tp_ram #(
      .DEPTH(CELLS),
      .WIDTH(CODE_W)
  ) u_ring (
      .clk  (clk),
      .re   (ring_read),
      .raddr(ring_rd_reg[CW-1:0]),
      .rdata(free_rdata),
      .we   (free_valid),
      .waddr(ring_wr_reg[CW-1:0]),
      .wdata(free_wdata)
  );

  jx_secded_dec #(
      .DATA_W(CW)
  ) u_free_dec (
      .data_in   (free_rdata[CW-1:0]),
      .check_in  (free_rdata[CODE_W-1:CW]),
      .data_out  (free_next),
      .check_out (free_check_fixed),
      .err_corr  (free_corr),
      .err_uncorr(free_uncorr)
  );

  // ==========================================================================
  // Entry errors
  // ==========================================================================
  // Link entries are checked in phase 0 or an idle cycle and free-list
  // entries in phase 5, so neither meets a cell word check.
  wire link_check_valid = link_load_reg && !link_bypass_reg;
  wire free_check_valid = spare_load_reg && !ring_bypass_reg;

  assign ecc_corr   = (link_check_valid && link_corr) || (free_check_valid && free_corr);
  assign ecc_uncorr = (link_check_valid && link_uncorr) || (free_check_valid && free_uncorr);

endmodule
