// ============================================================================
// jx_gate_sram_check.v : fakeram7 access rules at the macro pins
// ============================================================================

// The fakeram7 model decides on ce_in, we_in and addr_in with plain if
// statements and an array index, and each of these hides an unknown pin
// instead of showing it:
//
//   ce_in unknown    the model neither writes nor reads, where the macro can
//                    write the addressed word
//   we_in unknown    the model reads and keeps the word, where the macro can
//                    write it
//   addr_in unknown  the model drops the write, where the macro writes some
//                    word, and a read returns X only from the model
//
// Every rule therefore holds at the pins once check_on is set. Unknown write
// data is left out, because the model stores the X and returns it on the next
// read, where the output checks see it. The rules need X, so they are checked
// in Icarus only, where gate-reset instantiates the checker in its own copy of
// each model (gate_ivl_model.awk). Verilator has two states and cannot see
// them.
module jx_gate_sram_check #(
    parameter integer ADDR_W = 11
) (
    input wire              check_on,
    input wire              clk,
    input wire              ce_in,
    input wire              we_in,
    input wire [ADDR_W-1:0] addr_in
);

  always @(posedge clk) begin
    if (check_on) begin
      a_enable_known :
      assert (!$isunknown(ce_in))
      else $error("fakeram enable unknown");

      if (ce_in) begin
        a_write_enable_known :
        assert (!$isunknown(we_in))
        else $error("fakeram write enable unknown while enabled");

        a_address_known :
        assert (!$isunknown(addr_in))
        else $error("fakeram address %h unknown while enabled", addr_in);
      end
    end
  end

endmodule
