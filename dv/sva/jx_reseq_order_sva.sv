// ============================================================================
// jx_reseq_order_sva.sv : resequencer order and release checks
// ============================================================================

`include "jx_defs.vh"

module jx_reseq_order_sva (
    input wire                                       clk,
    input wire                                       rst,
    input wire                                       in_valid,
    input wire [                     `JX_PORT_W-1:0] in_src,
    input wire                                       in_class,
    input wire [                  `JX_NUM_PORTS-1:0] mb_dl_valid,
    input wire [       `JX_NUM_PORTS*`JX_PORT_W-1:0] mb_dl_input,
    input wire [        `JX_NUM_PORTS*`JX_SEQ_W-1:0] mb_dl_seq,
    input wire [                  `JX_NUM_PORTS-1:0] mb_dl_anon,
    input wire [                    `JX_PHASE_W-1:0] sc_phase,
    // Internal state
    input wire                                       file_append,
    input wire [                       `JX_PORT_W:0] arr_pair,
    input wire [                      `JX_SEQ_W-1:0] desc_seq_reg,
    input wire                                       release_fire,
    input wire [                     `JX_CELL_W-1:0] release_slot,
    input wire                                       s1_valid_reg,
    input wire [                       `JX_PORT_W:0] s1_pair_reg,
    input wire [                      `JX_SEQ_W-1:0] s1_seq_reg,
    input wire                                       s2_valid_reg,
    input wire [                       `JX_PORT_W:0] s2_pair_reg,
    input wire [                      `JX_SEQ_W-1:0] s2_seq_reg,
    input wire [                      `JX_CELLS-1:0] s2_hit_reg,
    input wire [                  2*`JX_NUM_PORTS-1:0] pend_reg,
    input wire [                      `JX_CELLS-1:0] tag_valid_reg,
    input wire [                       `JX_PORT_W:0] tag_pair_reg [`JX_CELLS],
    input wire [                      `JX_SEQ_W-1:0] tag_seq_reg  [`JX_CELLS],
    input wire [                      `JX_SEQ_W-1:0] expected_reg [2*`JX_NUM_PORTS]
);

  localparam int PW = `JX_PORT_W;
  localparam int PAIR_W = PW + 1;
  localparam int SW = `JX_SEQ_W;
  localparam int CELLS = `JX_CELLS;
  localparam int P = `JX_NUM_PORTS;
  localparam int WAIT_W = 10;

  // Release bound of an in-order held copy, in cycles. Its pair is issued
  // within the cycle bound of the fairness checker, and the search then
  // takes 3 cycles and at most 3 halted ones.
  localparam int RELEASE_BOUND = (12 * (6 * P + 132)) / 5 + 1 + 6;

  function automatic logic [PAIR_W-1:0] tag_pair(input int t);
    return tag_pair_reg[t];
  endfunction

  function automatic logic [SW-1:0] tag_seq(input int t);
    return tag_seq_reg[t];
  endfunction

  function automatic logic [SW-1:0] expected(input logic [PAIR_W-1:0] pair);
    return expected_reg[int'(pair)];
  endfunction

  // ==========================================================================
  // Per held copy: behind, in order and waiting, left behind
  // ==========================================================================
  logic [ CELLS-1:0] tag_behind;
  logic [ CELLS-1:0] tag_ready;
  logic [ CELLS-1:0] tag_stranded;
  logic [ CELLS-1:0] tag_late;
  logic [WAIT_W-1:0] wait_cnt   [CELLS];
  logic [ CELLS-1:0] arrival_dup;

  wire [PAIR_W-1:0] arrival_pair = {in_class, mb_dl_input[int'(in_src)*PW+:PW]};
  wire [SW-1:0] arrival_seq = mb_dl_seq[int'(in_src)*SW+:SW];
  wire arrival = in_valid && sc_phase == 3'd1 && mb_dl_valid[in_src] && !mb_dl_anon[in_src];

  always_comb begin
    for (int t = 0; t < CELLS; t++) begin
      logic [SW-1:0] ahead;
      ahead = tag_seq(t) - expected(tag_pair(t));
      tag_behind[t] = tag_valid_reg[t] && ahead[SW-1];
      tag_ready[t] = tag_valid_reg[t] && ahead == '0;
      tag_stranded[t] = tag_ready[t] && !pend_reg[tag_pair(t)] &&
          !(s1_valid_reg && s1_pair_reg == tag_pair(t) && s1_seq_reg == tag_seq(t)) &&
          !(s2_valid_reg && s2_hit_reg[t]);
      tag_late[t] = tag_ready[t] && int'(wait_cnt[t]) >= RELEASE_BOUND;
      arrival_dup[t] = arrival && tag_valid_reg[t] && tag_pair(t) == arrival_pair &&
          tag_seq(t) == arrival_seq;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < CELLS; t++) begin
      if (rst || !tag_ready[t]) wait_cnt[t] <= '0;
      else if (wait_cnt[t] != '1) wait_cnt[t] <= wait_cnt[t] + 1'b1;
    end
  end

  // ==========================================================================
  // Copies of one (input, class) leave in order, none twice
  // ==========================================================================
  a_append_expected :
  assert property (@(posedge clk) disable iff (rst)
      file_append |-> desc_seq_reg == expected(arr_pair));

  a_release_one :
  assert property (@(posedge clk) disable iff (rst) release_fire |-> $onehot(s2_hit_reg));

  a_release_expected :
  assert property (@(posedge clk) disable iff (rst)
      release_fire |-> tag_valid_reg[release_slot] && tag_pair(int'(release_slot)) == s2_pair_reg &&
          tag_seq(int'(release_slot)) == s2_seq_reg && s2_seq_reg == expected(s2_pair_reg));

  a_step_apart :
  assert property (@(posedge clk) disable iff (rst)
      file_append && release_fire |-> arr_pair != s2_pair_reg);

  a_held_not_behind :
  assert property (@(posedge clk) disable iff (rst) tag_behind == '0);

  // A delivered number is never still held, as the middle buffers guarantee
  a_arrival_unique :
  assert property (@(posedge clk) disable iff (rst) arrival_dup == '0);

  // ==========================================================================
  // An in-order held copy is searched for and leaves within the bound
  // ==========================================================================
  a_ready_searched :
  assert property (@(posedge clk) disable iff (rst) tag_stranded == '0);

  a_ready_released :
  assert property (@(posedge clk) disable iff (rst) tag_late == '0);

endmodule

bind jx_output jx_reseq_order_sva u_order (
    .clk          (clk),
    .rst          (rst),
    .in_valid     (in_valid),
    .in_src       (in_src),
    .in_class     (in_class),
    .mb_dl_valid  (mb_dl_valid),
    .mb_dl_input  (mb_dl_input),
    .mb_dl_seq    (mb_dl_seq),
    .mb_dl_anon   (mb_dl_anon),
    .sc_phase     (sc_phase),
    .file_append  (file_append),
    .arr_pair     (arr_pair),
    .desc_seq_reg (desc_seq_reg),
    .release_fire (release_fire),
    .release_slot (release_slot),
    .s1_valid_reg (s1_valid_reg),
    .s1_pair_reg  (s1_pair_reg),
    .s1_seq_reg   (s1_seq_reg),
    .s2_valid_reg (s2_valid_reg),
    .s2_pair_reg  (s2_pair_reg),
    .s2_seq_reg   (s2_seq_reg),
    .s2_hit_reg   (s2_hit_reg),
    .pend_reg     (pend_reg),
    .tag_valid_reg(tag_valid_reg),
    .tag_pair_reg (tag_pair_reg),
    .tag_seq_reg  (tag_seq_reg),
    .expected_reg (expected_reg)
);
