# ============================================================================
# sta_top.tcl : slow-corner timing of the stitched jx_top netlist
# ============================================================================

source [file join [file dirname [info script]] sta_load.tcl]

set report_dir $::env(JX_REPORT_DIR)
set tag        $::env(JX_TAG)
set errors     {}

lassign [jx_load_design] leaf_cells macros

# Before placement the reset tree is one unbuffered net with thousands of
# loads, so paths launched by the reset synchronizers are left to the
# layout timing, as in the unit runs.
set reset_flops [get_cells -quiet -hierarchical *rst_sync*chain_reg*]
if {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
}

# ----------------------------------------------------------------------------
# Slack per clock
# ----------------------------------------------------------------------------
set out [open $report_dir/${tag}_slack.txt w]
puts $out "design      $::env(JX_TOP)"
puts $out "netlist     $::env(JX_NETLIST)"
puts $out "corner      slow (SS libraries), ideal clocks"
puts $out "cells       $leaf_cells"
puts $out "macros      $macros"
close $out
puts "$tag linked: $leaf_cells cells, $macros macros"

set out [open $report_dir/${tag}_slack.txt a]
set worst_all {}
foreach clock {clk pclk} {
  if {[catch {
    set worst {}
    set tns 0.0
    set failing 0
    foreach path [find_timing_paths -path_delay max -path_group $clock \
                    -group_path_count 1 -endpoint_path_count 1] {
      set worst [get_property $path slack]
    }
    if {$worst eq {}} {
      error "no timed path"
    }
    foreach path [find_timing_paths -path_delay max -path_group $clock -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      set tns [expr {$tns + [get_property $path slack]}]
      incr failing
    }
    puts $out [format "%-5s worst setup slack %.1f ps" $clock $worst]
    puts $out [format "%-5s total negative slack %.1f ps" $clock $tns]
    puts $out [format "%-5s failing endpoints %d" $clock $failing]
    if {$worst_all eq {} || $worst < $worst_all} {
      set worst_all $worst
    }
  } message]} {
    lappend errors "slack of $clock: $message"
  }
}
close $out

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
# Each end is named with the unit it sits in, the child of jx_top above it
proc jx_unit_of {pin} {
  set top [sta::top_instance]
  set instance [$pin instance]
  if {$instance eq $top} {
    return "jx_top port"
  }
  while {[$instance parent] ne $top} {
    set instance [$instance parent]
  }
  if {[$instance is_leaf]} {
    return "jx_top"
  }
  return "[[$instance cell] name] [get_full_name $instance]"
}

if {[catch {
  set rows {}
  foreach path [find_timing_paths -path_delay max -group_path_count 10 \
                  -endpoint_path_count 1 -sort_by_slack] {
    lappend rows [list [get_property $path slack] \
                    [get_full_name [get_property $path startpoint]] \
                    [get_full_name [get_property $path endpoint]] \
                    [jx_unit_of [get_property $path startpoint]] \
                    [jx_unit_of [get_property $path endpoint]]]
  }
  if {[llength $rows] == 0} {
    error "no timed path"
  }
  set out [open $report_dir/${tag}_worst.txt w]
  set rank 0
  foreach row [lrange [lsort -real -index 0 $rows] 0 9] {
    lassign $row slack start end start_unit end_unit
    incr rank
    puts $out [format "%2d  %8.1f ps" $rank $slack]
    puts $out "    from  $start  ($start_unit)"
    puts $out "    to    $end  ($end_unit)"
  }
  close $out
  report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 > $report_dir/${tag}_paths.txt
  report_tns -digits 1 > $report_dir/${tag}_tns.txt
} message]} {
  lappend errors "worst paths: $message"
}

# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------
foreach message $errors {
  puts "$tag check failed: $message"
}
if {[llength $errors] > 0 || $worst_all eq {}} {
  exit 1
}
puts [format "%s worst setup slack %.1f ps, %d cells, %d macros" $tag $worst_all $leaf_cells $macros]
if {$worst_all < 0} {
  exit 1
}
puts "$tag meets timing"
