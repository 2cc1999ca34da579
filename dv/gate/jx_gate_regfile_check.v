// ============================================================================
// jx_gate_regfile_check.v : register-file access rule at the macro pins
// ============================================================================

// The macro's read data is undefined when the read address is being
// written, so the netlist must never issue such a read. The model only
// returns X there, which Verilator turns into a random value, so the rule is
// checked at the pins. It is an immediate assertion, so that it starts with
// the harness's other checkers once both resets have reached the core, and
// not in the power-up cycles that run from random flop values. Icarus has no
// assertion control, so check_on gives the same start there.
module jx_gate_regfile_check (
    input wire       check_on,
    input wire       rclk,
    input wire       ren_in,
    input wire [6:0] raddr_in,
    input wire       wen_in,
    input wire [6:0] waddr_in
);

  always @(posedge rclk) begin
    if (check_on) begin
      a_no_read_during_write :
      assert (!(ren_in && wen_in && (raddr_in == waddr_in)))
      else $error("register-file read of address %0d while it is written", raddr_in);
    end
  end

endmodule

// Icarus has no bind, so gate-reset instantiates the checker in its own
// copy of the model instead (gate_ivl_model.awk)
`ifndef __ICARUS__
bind fakeregfile_128x64 jx_gate_regfile_check u_access_check (
    .check_on(1'b1),
    .rclk    (rclk),
    .ren_in  (ren_in),
    .raddr_in(raddr_in),
    .wen_in  (wen_in),
    .waddr_in(waddr_in)
);
`endif
