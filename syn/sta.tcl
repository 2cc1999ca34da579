# ============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# ============================================================================

source [file join [file dirname [info script]] sta_load.tcl]

# The clocks are ideal, so constraints.sdc leaves out the clock skew margin
set ::jx_ideal_clocks 1
lassign [jx_load_design] cells macros

# In a run of jx_top the release of the core reset synchronizer is left to
# make synth-top, which gives its paths through the reset gates of jx_top two
# cycles. It is picked out by its instance name in jx_top, because the
# synchronizer of the core reset level in jx_ctrl (u_apb.u_core_rst_sync) has
# a similar name and is an ordinary pclk flop.
set reset_flops [get_cells -quiet {u_core_rst_sync.chain_reg*}]
if {[llength $reset_flops] > 0} {
  set_false_path -from $reset_flops
}

set report_dir $::env(JX_REPORT_DIR)
set tag        $::env(JX_TAG)

# Worst slack and size
set worst [sta::worst_slack -max]
set worst_hold [sta::worst_slack -min]
set out [open $report_dir/${tag}_slack.txt w]
puts $out "design      $::env(JX_TOP)"
puts $out "netlist     $::env(JX_NETLIST)"
puts $out "corner      slow (SS libraries)"
foreach clock [all_clocks] {
  puts $out [format "clock       %s %.0f ps" [get_full_name $clock] [get_property $clock period]]
}
puts $out [format "worst setup slack %.1f ps" $worst]
puts $out [format "total negative slack %.1f ps" [sta::total_negative_slack -max]]
puts $out [format "worst hold slack %.1f ps" $worst_hold]
puts $out "cells       $cells"
puts $out "macros      $macros"

# Worst slack per capturing clock
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  foreach {check delay} {setup max hold min} {
    set slack {}
    foreach path [find_timing_paths -path_delay $delay -path_group $name \
                    -group_path_count 1 -endpoint_path_count 1] {
      set slack [get_property $path slack]
    }
    if {$slack eq {}} {
      puts $out [format "%-5s worst %s slack none" $name $check]
    } else {
      puts $out [format "%-5s worst %s slack %.1f ps" $name $check $slack]
    }
  }
}
close $out
puts [format "%s worst setup slack %.1f ps, worst hold slack %.1f ps, %d cells, %d macros" \
        $tag $worst $worst_hold $cells $macros]

# Top paths
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/${tag}_paths.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/${tag}_hold_paths.txt
report_tns > $report_dir/${tag}_tns.txt

# ----------------------------------------------------------------------------
# Port budget check
# ----------------------------------------------------------------------------
# Every output must be valid within its budget and held for its minimum
# delay, so it is listed when its setup or hold slack is negative, and when
# an input port reaches it through logic alone. Feed-throughs are found in
# the netlist rather than among the timed paths, so that an exception cannot
# hide one. A feed-through is allowed only where the SDC declares it false.
# It is then listed as "false" with the slack it has once the exception is
# lifted, which is done last because it changes the constraints. A part of
# the check that fails to run fails the check.

# Worst path per output port, as {port {slack start}}
proc jx_port_slacks {delay args} {
  set slacks [dict create]
  foreach path [find_timing_paths -path_delay $delay -group_path_count 1000000 \
                  -endpoint_path_count 1 {*}$args] {
    dict set slacks [get_full_name [get_property $path endpoint]] \
      [list [get_property $path slack] [get_full_name [get_property $path startpoint]]]
  }
  return $slacks
}

proc jx_slack_of {slacks port} {
  if {[dict exists $slacks $port]} {
    return [lindex [dict get $slacks $port] 0]
  }
  return {}
}

set budget_rows   {}
set budget_errors {}
set setup_slacks  [dict create]
set hold_slacks   [dict create]
set feed_throughs {}

if {[catch {
  if {[llength [all_outputs]] == 0} {
    error "no output ports"
  }
  set setup_slacks [jx_port_slacks max -to [all_outputs]]
  set hold_slacks  [jx_port_slacks min -to [all_outputs]]
  dict for {port row} $setup_slacks {
    lassign $row slack from
    if {$slack < 0} {
      lappend budget_rows [list late $port $slack [jx_slack_of $hold_slacks $port] $from]
    }
  }
  dict for {port row} $hold_slacks {
    lassign $row slack from
    if {$slack < 0} {
      lappend budget_rows [list early $port [jx_slack_of $setup_slacks $port] $slack $from]
    }
  }
} message]} {
  lappend budget_errors "output slack: $message"
}

if {[catch {
  foreach output [all_outputs] {
    foreach start [get_fanin -to $output -startpoints_only -flat] {
      if {[get_property $start is_port] &&
          ![jx_match_any [get_full_name $start] $clock_patterns]} {
        lappend feed_throughs [list $start $output]
      }
    }
  }
} message]} {
  lappend budget_errors "feed-throughs: $message"
}

set hidden {}
foreach pair $feed_throughs {
  lassign $pair input output
  if {[catch {
    set setup [jx_port_slacks max -from $input -to $output]
    set hold  [jx_port_slacks min -from $input -to $output]
    set port  [get_full_name $output]
    if {[dict size $setup] == 0 && [dict size $hold] == 0} {
      lappend hidden $pair
    } else {
      lappend budget_rows [list through $port [jx_slack_of $setup $port] \
                             [jx_slack_of $hold $port] [get_full_name $input]]
    }
  } message]} {
    lappend budget_errors "feed-through to [get_full_name $output]: $message"
  }
}

set false_rows {}
foreach pair $hidden {
  lassign $pair input output
  if {[catch {
    unset_path_exceptions -from $input -to $output
    set setup [jx_port_slacks max -from $input -to $output]
    set hold  [jx_port_slacks min -from $input -to $output]
    set port  [get_full_name $output]
    if {[dict size $setup] == 0} {
      error "no timed path after the exception is lifted"
    }
    lappend false_rows [list false $port [jx_slack_of $setup $port] \
                          [jx_slack_of $hold $port] [get_full_name $input]]
  } message]} {
    lappend budget_errors "false path to [get_full_name $output]: $message"
  }
}

proc jx_ps {value} {
  if {$value eq {}} {
    return "-"
  }
  return [format %.1f $value]
}

set out [open $report_dir/${tag}_budget.txt w]
puts $out [format "%-8s  %-40s  %10s  %10s  %s" kind port "setup (ps)" "hold (ps)" from]
foreach row [concat [lsort -index 1 $budget_rows] [lsort -index 1 $false_rows]] {
  lassign $row kind port setup hold from
  puts $out [format "%-8s  %-40s  %10s  %10s  %s" $kind $port [jx_ps $setup] [jx_ps $hold] $from]
}
foreach message $budget_errors {
  puts $out "error     $message"
}
close $out

set budget_ports [llength [lsort -unique [lmap row $budget_rows {lindex $row 1}]]]
set false_ports  [llength [lsort -unique [lmap row $false_rows {lindex $row 1}]]]
set out [open $report_dir/${tag}_slack.txt a]
puts $out "budget list $budget_ports output ports"
puts $out "false-path list $false_ports output ports"
close $out
puts [format "%s budget list: %d output ports, %d behind SDC false paths, %d check errors" \
        $tag $budget_ports $false_ports [llength $budget_errors]]

# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------
if {$worst < 0 || $budget_ports > 0 || [llength $budget_errors] > 0} {
  puts "$tag fails timing: worst slack [format %.1f $worst] ps, see ${tag}_budget.txt"
  exit 1
}
puts "$tag meets timing"
