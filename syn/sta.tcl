# ============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# ============================================================================

source [file join [file dirname [info script]] sta_load.tcl]
lassign [jx_load_design] cells macros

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

# ----------------------------------------------------------------------------
# Port budget check
# ----------------------------------------------------------------------------
# Every output must be valid within the budget of its rule, so it is listed
# when it misses its output delay or when an input port reaches it through
# logic alone. A feed-through is allowed only where the SDC removes it from
# timing. A part of the check that fails to run fails the check.
proc jx_port_paths {args} {
  set rows {}
  foreach path [find_timing_paths -path_delay max -group_path_count 1000000 \
                  -endpoint_path_count 1 {*}$args] {
    lappend rows [list [get_full_name [get_property $path endpoint]] \
                    [get_property $path slack] \
                    [get_full_name [get_property $path startpoint]]]
  }
  return $rows
}

set budget_rows {}
set budget_errors {}
set data_inputs {}
foreach port [all_inputs] {
  if {![jx_match_any [get_full_name $port] $clock_patterns]} {
    lappend data_inputs $port
  }
}

if {[catch {
  if {[llength [all_outputs]] == 0} {
    error "no output ports"
  }
  foreach row [jx_port_paths -to [all_outputs] -slack_max 0] {
    lappend budget_rows [concat late $row]
  }
} message]} {
  lappend budget_errors "output slack: $message"
}

if {[catch {
  if {[llength $data_inputs] > 0} {
    foreach row [jx_port_paths -from $data_inputs -to [all_outputs]] {
      lappend budget_rows [concat through $row]
    }
  }
} message]} {
  lappend budget_errors "feed-throughs: $message"
}

set out [open $report_dir/${tag}_budget.txt w]
puts $out [format "%-8s  %-40s  %10s  %s" kind port "slack (ps)" from]
foreach row [lsort -index 1 $budget_rows] {
  lassign $row kind port slack from
  puts $out [format "%-8s  %-40s  %10.1f  %s" $kind $port $slack $from]
}
foreach message $budget_errors {
  puts $out "error     $message"
}
close $out

set budget_ports [llength [lsort -unique [lmap row $budget_rows {lindex $row 1}]]]
set out [open $report_dir/${tag}_slack.txt a]
puts $out "budget list $budget_ports output ports"
close $out
puts [format "%s budget list: %d output ports, %d check errors" \
        $tag $budget_ports [llength $budget_errors]]

# Top paths
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/${tag}_paths.txt
report_tns > $report_dir/${tag}_tns.txt

# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------
if {$worst < 0 || $budget_ports > 0 || [llength $budget_errors] > 0} {
  puts "$tag fails timing: worst slack [format %.1f $worst] ps, see ${tag}_budget.txt"
  exit 1
}
puts "$tag meets timing"
