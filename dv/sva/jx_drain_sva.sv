// ============================================================================
// jx_drain_sva.sv : middle-buffer copies against loss skips and counts
// ============================================================================

`include "jx_defs.vh"
`include "jx_order_defs.vh"

module jx_drain_sva #(
    parameter integer P = `JX_NUM_PORTS
) (
    input wire                             clk,
    input wire                             rst,
    input wire                             sc_start,
    input wire [          `JX_PHASE_W-1:0] sc_phase,
    input wire [                    P-1:0] cp_valid,
    input wire [         P*`JX_PORT_W-1:0] cp_output,
    input wire [                    P-1:0] cp_class,
    input wire [         P*`JX_PORT_W-1:0] cp_input,
    input wire [          P*`JX_SEQ_W-1:0] cp_seq,
    input wire [                    P-1:0] out_valid,
    input wire [         P*`JX_PORT_W-1:0] out_src,
    input wire [                    P-1:0] out_class,
    input wire [                    P-1:0] mb_fatal,
    input wire [                    P-1:0] ob_fatal,
    input wire [P*`JX_IB_FATAL_CHECKS-1:0] ib_fatal_hit
);

  localparam int PW = `JX_PORT_W;
  localparam int SW = `JX_SEQ_W;
  localparam int CELLS = `JX_CELLS;
  localparam int PAIRS = 2 * P;
  localparam int HALF = 1 << (SW - 1);
  localparam int STW = `JX_STAMP_W;
  localparam int EPOCH_W = `JX_EPOCH_W;
  // Stamp field of a middle-buffer descriptor {stamp, poisoned, input, seq}
  localparam int DESC_STAMP = SW + PW + 1;

  // Every copy of every VOQ, written at the SC start that the middle buffer
  // takes it and removed at the SC start of its delivery. A fatal event
  // leaves the buffers undefined, so the checks stop until the next reset.
  logic [PW-1:0] voq_input[P][P][2][CELLS];
  logic [SW-1:0] voq_seq  [P][P][2][CELLS];
  int            voq_head [P][P][2];
  int            voq_count[P][P][2];
  logic          fly_valid[P];
  logic [PW-1:0] fly_src  [P];
  logic          fly_class[P];
  logic [PW-1:0] fly_input[P];
  logic [SW-1:0] fly_seq  [P];
  logic          written  [P][2][P];
  logic [SW-1:0] last_seq [P][2][P];
  logic          fatal_reg;
  logic [P-1:0]  pop_empty_reg;
  logic [P-1:0]  push_full_reg;
  logic [P-1:0]  wrong_skip_reg;
  logic [P-1:0]  count_wrong_reg;
  logic [P-1:0]  order_wrong_reg;
  logic [P-1:0]  stamp_wrong_reg;
  logic          rst_q;

  // Class count of every output and class from the copies taken, and whether
  // the SC is a class SC of that pair
  logic [STW-1:0] class_count[P][2];
  logic           class_sc   [P][2];

  wire fatal = fatal_reg || (mb_fatal != '0) || (ob_fatal != '0) || (ib_fatal_hit != '0);

  // Skip of each output: its pair and the number it steps over
  logic [    P-1:0] skip_any;
  logic [PW:0]      skip_pair[P];
  logic [SW-1:0]    skip_seq [P];
  logic [`JX_CELL_CNT_W-1:0] occ[P][PAIRS];

  // Class counts and ticks of the outputs, the middle-buffer view of them
  // (index class * P + output), and the stamp of the copy each buffer writes
  logic [STW-1:0] out_count[P][2];
  logic           out_tick [P][2];
  logic [STW-1:0] mid_stamp[P];
  logic [P-1:0][PAIRS-1:0] order_apart;

  genvar go, gs, gm;
  generate
    for (go = 0; go < P; go = go + 1) begin : g_skip
      assign skip_any[go] = g_out[go].u_output.u_loss.fire_hot != '0;
      always_comb begin
        skip_pair[go] = '0;
        for (int k = 0; k < PAIRS; k++)
          if (g_out[go].u_output.u_loss.fire_hot[k]) skip_pair[go] = k[PW:0];
        skip_seq[go] = g_out[go].u_output.expected_reg[skip_pair[go]];
      end
      for (gs = 0; gs < PAIRS; gs = gs + 1) begin : g_set
        assign occ[go][gs] = g_out[go].u_output.u_loss.occ_reg[gs];
      end
      for (gs = 0; gs < 2; gs = gs + 1) begin : g_class
        assign out_count[go][gs] = g_out[go].u_output.u_loss.order_count_reg[gs];
        assign out_tick[go][gs]  = g_out[go].u_output.u_loss.order_tick_reg[gs];
      end
    end
    for (gm = 0; gm < P; gm = gm + 1) begin : g_order
      assign mid_stamp[gm] = g_mid[gm].u_mid_buf.cp_desc[DESC_STAMP+:STW];
      for (gs = 0; gs < PAIRS; gs = gs + 1) begin : g_voq
        assign order_apart[gm][gs] =
            g_mid[gm].u_mid_buf.order_count[gs*STW+:STW] != out_count[gs%P][gs/P] ||
            g_mid[gm].u_mid_buf.order_tick[gs] != out_tick[gs%P][gs/P];
      end
    end
  endgenerate

  always_ff @(posedge clk) rst_q <= rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      fatal_reg       <= 1'b0;
      pop_empty_reg   <= '0;
      push_full_reg   <= '0;
      wrong_skip_reg  <= '0;
      count_wrong_reg <= '0;
      order_wrong_reg <= '0;
      stamp_wrong_reg <= '0;
      for (int o = 0; o < P; o++)
        for (int c = 0; c < 2; c++) begin
          class_count[o][c] <= '0;
          class_sc[o][c]    <= 1'b0;
        end
      for (int m = 0; m < P; m++)
        for (int o = 0; o < P; o++)
          for (int c = 0; c < 2; c++) begin
            voq_head[m][o][c]  <= 0;
            voq_count[m][o][c] <= 0;
          end
      for (int o = 0; o < P; o++) begin
        fly_valid[o] <= 1'b0;
        for (int c = 0; c < 2; c++)
          for (int i = 0; i < P; i++) written[o][c][i] <= 1'b0;
      end
    end else begin
      if (fatal) fatal_reg <= 1'b1;
      pop_empty_reg   <= '0;
      push_full_reg   <= '0;
      wrong_skip_reg  <= '0;
      count_wrong_reg <= '0;
      order_wrong_reg <= '0;
      stamp_wrong_reg <= '0;

      // A skipped number was written, and is neither queued nor delivered
      for (int o = 0; o < P; o++) begin
        if (skip_any[o]) begin
          int c;
          int i;
          logic [SW-1:0] ahead;
          c = int'(skip_pair[o][PW]);
          i = int'(skip_pair[o][PW-1:0]);
          ahead = last_seq[o][c][i] - skip_seq[o];
          if (!written[o][c][i] || ahead >= SW'(HALF)) wrong_skip_reg[o] <= 1'b1;
          if (fly_valid[o] && fly_class[o] == c[0] && int'(fly_input[o]) == i && fly_seq[o] == skip_seq[o])
            wrong_skip_reg[o] <= 1'b1;
          for (int m = 0; m < P; m++)
            for (int k = 0; k < voq_count[m][o][c]; k++) begin
              int slot;
              slot = (voq_head[m][o][c] + k) % CELLS;
              if (int'(voq_input[m][o][c][slot]) == i && voq_seq[m][o][c][slot] == skip_seq[o])
                wrong_skip_reg[o] <= 1'b1;
            end
        end
      end

      // The occupancy counts of each output, checked outside phase 1, in
      // which a write is counted here a cycle before the output counts it
      if (sc_phase != 3'd1) begin
        for (int o = 0; o < P; o++)
          for (int c = 0; c < 2; c++)
            for (int m = 0; m < P; m++) begin
              int expect_count;
              expect_count = voq_count[m][o][c] +
                  ((fly_valid[o] && int'(fly_src[o]) == m && fly_class[o] == c[0]) ? 1 : 0);
              if (int'(occ[o][c*P+m]) != expect_count) count_wrong_reg[o] <= 1'b1;
            end
      end

      // The class counts of each output, checked outside phase 1, in which
      // a class SC is counted here a cycle before the output counts it. The
      // tick of a pair falls in phase 2 of a class SC whose count starts an
      // epoch. The first cycle after a reset is left out, because the units
      // leave reset a cycle after this checker.
      if (!rst_q)
        for (int o = 0; o < P; o++)
          for (int c = 0; c < 2; c++) begin
            logic tick_due;
            tick_due = sc_phase == 3'd2 && class_sc[o][c] && class_count[o][c][EPOCH_W-1:0] == '0;
            if (sc_phase != 3'd1 && out_count[o][c] != class_count[o][c]) order_wrong_reg[o] <= 1'b1;
            if (out_tick[o][c] != tick_due) order_wrong_reg[o] <= 1'b1;
          end

      // Every copy is written with the class count of its output and class
      // in its SC
      if (sc_phase == 3'd5)
        for (int m = 0; m < P; m++) begin
          if (cp_valid[m]) begin
            int o;
            int c;
            o = int'(cp_output[m*PW+:PW]);
            c = int'(cp_class[m]);
            if (mid_stamp[m] != out_count[o][c] || mid_stamp[m] != class_count[o][c])
              stamp_wrong_reg[m] <= 1'b1;
          end
        end

      // The copy in delivery is filed at the end of phase 5
      if (sc_phase == 3'd5)
        for (int o = 0; o < P; o++) fly_valid[o] <= 1'b0;

      if (sc_start) begin
        // Deliveries leave the head of their VOQ
        for (int o = 0; o < P; o++) begin
          if (out_valid[o]) begin
            int m;
            int c;
            m = int'(out_src[o*PW+:PW]);
            c = int'(out_class[o]);
            if (voq_count[m][o][c] == 0) begin
              pop_empty_reg[o] <= 1'b1;
            end else begin
              fly_valid[o] <= 1'b1;
              fly_src[o]   <= PW'(m);
              fly_class[o] <= c[0];
              fly_input[o] <= voq_input[m][o][c][voq_head[m][o][c]];
              fly_seq[o]   <= voq_seq[m][o][c][voq_head[m][o][c]];
              voq_head[m][o][c] <= (voq_head[m][o][c] + 1) % CELLS;
            end
          end
        end

        // A class SC steps the count of its pair
        for (int o = 0; o < P; o++)
          for (int c = 0; c < 2; c++) begin
            logic taken;
            taken = 1'b0;
            for (int m = 0; m < P; m++)
              if (cp_valid[m] && int'(cp_output[m*PW+:PW]) == o && int'(cp_class[m]) == c) taken = 1'b1;
            class_sc[o][c] <= taken;
            if (taken) class_count[o][c] <= class_count[o][c] + 1'b1;
          end

        // Copies join the tail of their VOQ
        for (int m = 0; m < P; m++) begin
          if (cp_valid[m]) begin
            int o;
            int c;
            int i;
            o = int'(cp_output[m*PW+:PW]);
            c = int'(cp_class[m]);
            i = int'(cp_input[m*PW+:PW]);
            if (voq_count[m][o][c] >= CELLS) begin
              push_full_reg[m] <= 1'b1;
            end else begin
              voq_input[m][o][c][(voq_head[m][o][c] + voq_count[m][o][c]) % CELLS] <= cp_input[m*PW+:PW];
              voq_seq[m][o][c][(voq_head[m][o][c] + voq_count[m][o][c]) % CELLS]   <= cp_seq[m*SW+:SW];
            end
            written[o][c][i]  <= 1'b1;
            last_seq[o][c][i] <= cp_seq[m*SW+:SW];
          end
        end
        // A VOQ can gain and lose a copy at one SC start, so its count is
        // written once, after both sides are known
        for (int m = 0; m < P; m++)
          for (int o = 0; o < P; o++)
            for (int c = 0; c < 2; c++) begin
              int delta;
              delta = 0;
              if (out_valid[o] && int'(out_src[o*PW+:PW]) == m && int'(out_class[o]) == c &&
                  voq_count[m][o][c] != 0)
                delta = delta - 1;
              if (cp_valid[m] && int'(cp_output[m*PW+:PW]) == o && int'(cp_class[m]) == c &&
                  voq_count[m][o][c] < CELLS)
                delta = delta + 1;
              if (delta != 0) voq_count[m][o][c] <= voq_count[m][o][c] + delta;
            end
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  a_skip_not_queued :
  assert property (@(posedge clk) disable iff (rst || fatal) wrong_skip_reg == '0);

  a_occ_matches :
  assert property (@(posedge clk) disable iff (rst || fatal) count_wrong_reg == '0);

  // Every delivery leaves a VOQ that holds a copy, and no VOQ outgrows a buffer
  a_occ_no_underflow :
  assert property (@(posedge clk) disable iff (rst || fatal) pop_empty_reg == '0);

  a_occ_no_overflow :
  assert property (@(posedge clk) disable iff (rst || fatal) push_full_reg == '0);

  // Every middle buffer sees the class counts and ticks of every output
  a_order_seen :
  assert property (@(posedge clk) disable iff (rst) order_apart == '0);

  // A class count steps once per class SC and ticks at the start of each
  // epoch, and every copy carries the count of its class SC
  a_order_counts :
  assert property (@(posedge clk) disable iff (rst) order_wrong_reg == '0);

  a_stamp_written :
  assert property (@(posedge clk) disable iff (rst) stamp_wrong_reg == '0);

endmodule

bind jx_top jx_drain_sva u_drain_sva (
    .clk         (clk),
    .rst         (rst),
    .sc_start    (sc_start),
    .sc_phase    (sc_phase),
    .cp_valid    (cp_valid),
    .cp_output   (cp_output),
    .cp_class    (cp_class),
    .cp_input    (cp_input),
    .cp_seq      (cp_seq),
    .out_valid   (out_valid),
    .out_src     (out_src),
    .out_class   (out_class),
    .mb_fatal    (mb_fatal),
    .ob_fatal    (ob_fatal),
    .ib_fatal_hit(ib_fatal_hit)
);
