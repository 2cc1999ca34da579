// ============================================================================
// jx_gate_cells.v : Verilator models of the ASAP7 sequential cells
// ============================================================================

// The library models of these cells are UDP tables, which Verilator does
// not read. Icarus uses the library models instead.

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input wire D,
    input wire RESETN,
    input wire SETN,
    input wire CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) QN <= 1'b1;
    else if (!SETN) QN <= 1'b0;
    else QN <= ~D;
  end

endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(negedge CLK) Q <= D;

endmodule
