# ============================================================================
# gate_ivl_model.awk : Icarus copy of a RAM model with its checker
# ============================================================================

# Icarus has no bind, so the access checker that Verilator binds is placed
# in the model itself, ahead of its endmodule. The checkers start when the
# testbench signal named by JX_GATE_CHECK_ON is set. A model without a
# checker fails the copy.
/^module / {
  name = $2
  sub(/\(.*/, "", name)
}

/addr_in[,;]?$/ && match($0, /\[ *[0-9]+ *: *0 *\]/) {
  width = substr($0, RSTART + 1, RLENGTH - 2)
  sub(/ *:.*/, "", width)
  addr_width = width + 1
}

/^endmodule/ && name ~ /^fakeregfile_128x64$/ {
  print "  jx_gate_regfile_check u_access_check ("
  print "      .check_on(`JX_GATE_CHECK_ON),"
  print "      .rclk    (rclk),"
  print "      .ren_in  (ren_in),"
  print "      .raddr_in(raddr_in),"
  print "      .wen_in  (wen_in),"
  print "      .waddr_in(waddr_in)"
  print "  );"
  print ""
  hooked = 1
}

/^endmodule/ && name ~ /^fakeram7_/ && addr_width > 0 {
  print "  jx_gate_sram_check #("
  print "      .ADDR_W(" addr_width ")"
  print "  ) u_access_check ("
  print "      .check_on(`JX_GATE_CHECK_ON),"
  print "      .clk     (clk),"
  print "      .ce_in   (ce_in),"
  print "      .we_in   (we_in),"
  print "      .addr_in (addr_in)"
  print "  );"
  print ""
  hooked = 1
}

{ print }

END {
  if (!hooked) {
    print "gate_ivl_model.awk: no checker for module " name > "/dev/stderr"
    exit 1
  }
}
