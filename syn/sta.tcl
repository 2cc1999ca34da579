# ============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# ============================================================================

foreach lib $::env(JX_LIBS) {
  read_liberty $lib
}
read_verilog $::env(JX_NETLIST)
link_design $::env(JX_TOP)
read_sdc $::env(JX_SDC)

# Before placement the reset tree is one unbuffered net with thousands of
# loads, so paths launched by the reset synchronizers are left to the
# layout timing and only data paths are timed here.
set reset_flops [get_cells -quiet -hierarchical *rst_sync*chain_reg*]
if {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
}

set report_dir $::env(JX_REPORT_DIR)
set tag        $::env(JX_TAG)

# Worst slack and size
set worst [sta::worst_slack -max]
set cells [llength [get_cells -hierarchical *]]
set macros [llength [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"]]
set out [open $report_dir/${tag}_slack.txt w]
puts $out "design      $::env(JX_TOP)"
puts $out "netlist     $::env(JX_NETLIST)"
puts $out "corner      slow (SS libraries)"
puts $out "clock       clk 1667 ps"
puts $out [format "worst setup slack %.1f ps" $worst]
puts $out [format "total negative slack %.1f ps" [sta::total_negative_slack -max]]
puts $out "cells       $cells"
puts $out "macros      $macros"
close $out
puts [format "%s worst setup slack %.1f ps, %d cells, %d macros" $tag $worst $cells $macros]

# Top paths
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/${tag}_paths.txt
report_tns > $report_dir/${tag}_tns.txt
