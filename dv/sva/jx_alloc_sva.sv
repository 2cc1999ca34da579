// ============================================================================
// jx_alloc_sva.sv : allocator and copy crossbar checks
// ============================================================================

`include "jx_defs.vh"

module jx_alloc_sva (
    input wire                                   clk,
    input wire                                   rst,
    input wire [                `JX_PHASE_W-1:0] sc_phase,
    input wire [              `JX_NUM_PORTS-1:0] dec_valid,
    input wire [  `JX_NUM_PORTS*`JX_QUEUE_W-1:0] dec_queue,
    input wire [                  `JX_FCN_W-1:0] dec_total,
    input wire [`JX_NUM_PORTS*`JX_NUM_PORTS-1:0] head_fanout,
    input wire [              `JX_NUM_PORTS-1:0] cp_valid,
    input wire [   `JX_NUM_PORTS*`JX_PORT_W-1:0] cp_output,
    input wire [   `JX_NUM_PORTS*`JX_PORT_W-1:0] cp_input,
    input wire [              `JX_NUM_PORTS-1:0] cp_word_valid,
    input wire [              `JX_NUM_PORTS-1:0] alloc_unused
);

  localparam integer P = `JX_NUM_PORTS;
  localparam integer PW = `JX_PORT_W;
  localparam integer QW = `JX_QUEUE_W;
  localparam integer FW = `JX_FCN_W;
  localparam [`JX_PHASE_W-1:0] PHASE_ISSUE = 3'd5;

  // --------------------------------------------------------------------------
  // Decision history
  // --------------------------------------------------------------------------
  logic [FW-1:0] issued_total_reg;
  logic [ P-1:0] issued_valid_reg;
  logic          issued_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      issued_total_reg <= '0;
      issued_valid_reg <= '0;
      issued_reg       <= 1'b0;
    end else if (sc_phase == PHASE_ISSUE) begin
      issued_total_reg <= dec_total;
      issued_valid_reg <= dec_valid;
      issued_reg       <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Copy counts
  // --------------------------------------------------------------------------
  function automatic int fanout_sum(input logic [P*P-1:0] fanout, input logic [P-1:0] valid);
    int sum = 0;
    for (int i = 0; i < P; i++) if (valid[i]) sum += $countones(fanout[i*P+:P]);
    return sum;
  endfunction

  function automatic bit fanout_fits(input logic [P*P-1:0] fanout, input logic [P-1:0] valid,
                                     input logic [P*QW-1:0] queue);
    for (int i = 0; i < P; i++) begin
      if (valid[i] && ($countones(fanout[i*P+:P]) > int'(queue[i*QW+:QW-1]) + 1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit copies_distinct(input logic [P-1:0] valid, input logic [P*PW-1:0] inputs,
                                         input logic [P*PW-1:0] outputs);
    for (int a = 0; a < P; a++) begin
      for (int b = a + 1; b < P; b++) begin
        if (valid[a] && valid[b] && (inputs[a*PW+:PW] == inputs[b*PW+:PW]) &&
            (outputs[a*PW+:PW] == outputs[b*PW+:PW]))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit sources_selected(input logic [P-1:0] valid, input logic [P*PW-1:0] inputs,
                                          input logic [P-1:0] selected);
    for (int m = 0; m < P; m++) if (valid[m] && !selected[inputs[m*PW+:PW]]) return 1'b0;
    return 1'b1;
  endfunction

  wire fanout_phase = (sc_phase >= 3'd2) && (sc_phase <= 3'd5);

  a_total_bound :
  assert property (@(posedge clk) disable iff (rst) dec_total <= P);

  a_copy_sum :
  assert property (@(posedge clk) disable iff (rst) fanout_phase |-> fanout_sum(
      head_fanout, dec_valid
  ) <= P);

  a_fanout_fits :
  assert property (@(posedge clk) disable iff (rst) fanout_phase |-> fanout_fits(
      head_fanout, dec_valid, dec_queue
  ));

  // One copy or one unused flag per reserved buffer, never both
  a_one_per_buffer :
  assert property (@(posedge clk) disable iff (rst) (cp_valid & alloc_unused) == '0);

  a_reserved_accounted :
  assert property (@(posedge clk) disable iff (rst) (issued_reg && sc_phase == 3'd0) |-> $countones(
      cp_valid | alloc_unused
  ) == int'(issued_total_reg));

  a_copies_distinct :
  assert property (@(posedge clk) disable iff (rst) copies_distinct(cp_valid, cp_input, cp_output));

  a_sources_selected :
  assert property (@(posedge clk) disable iff (rst)
      (issued_reg && sc_phase == 3'd0) |-> sources_selected(
      cp_valid, cp_input, issued_valid_reg
  ));

  // Copy fields change only at the end of phase 5
  a_copy_held :
  assert property (@(posedge clk) disable iff (rst) (sc_phase != PHASE_ISSUE) |=> ($stable(
      cp_valid
  ) && $stable(
      cp_input
  ) && $stable(
      cp_output
  ) && $stable(
      alloc_unused
  )));

  a_word_has_copy :
  assert property (@(posedge clk) disable iff (rst) (cp_word_valid & ~cp_valid) == '0);

endmodule

bind jx_alloc jx_alloc_sva u_sva (
    .clk          (clk),
    .rst          (rst),
    .sc_phase     (sc_phase),
    .dec_valid    (dec_valid),
    .dec_queue    (dec_queue),
    .dec_total    (dec_total),
    .head_fanout  (head_fanout),
    .cp_valid     (cp_valid),
    .cp_output    (cp_output),
    .cp_input     (cp_input),
    .cp_word_valid(cp_word_valid),
    .alloc_unused (alloc_unused)
);
