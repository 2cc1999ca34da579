# ============================================================================
# hold_repair.tcl : hold repair without the flow's buffer limit
# ============================================================================

# Sourced before clock tree synthesis and before global routing. The stock
# repair stops at a buffer count of a fifth of the instances. In a unit of a
# few hundred cells the outputs alone need more than that, because every
# output holds for the clock skew margin of syn/constraints.sdc.
if {[llength [info commands ::jx_repair_timing_stock]] == 0} {
  rename ::repair_timing_helper ::jx_repair_timing_stock
  proc ::repair_timing_helper {args} {
    ::jx_repair_timing_stock -max_buffer_percent 100 {*}$args
  }
}
