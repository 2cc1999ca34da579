# ============================================================================
# sta_top.tcl : slow-corner timing of the stitched jx_top netlist
# ============================================================================

source [file join [file dirname [info script]] sta_load.tcl]

set report_dir $::env(JX_REPORT_DIR)
set tag        $::env(JX_TAG)
set errors     {}

lassign [jx_load_design] leaf_cells macros

# ----------------------------------------------------------------------------
# Reset release paths
# ----------------------------------------------------------------------------
# The release of the core reset leaves the last flop of u_core_rst_sync and
# reaches the D pins of the unit reset stage in jx_top with a full cycle.
# Each stage flop drives the rst input of one unit. Synthesis buffers the net
# inside each unit, but jx_top is synthesized with the units as black boxes,
# so the cell behind each stage flop drives every load of its unit. The
# release is timed in a path group of its own, so that the clk figures stay
# those of the data paths. The APB-side synchronizers are timed with the rest
# of the pclk domain.
set reset_inputs {}
foreach cell [get_cells *] {
  set pin [get_pins -quiet [get_full_name $cell]/rst]
  if {[get_property $cell is_hierarchical] && [llength $pin] == 1} {
    lappend reset_inputs $pin
  }
}
if {[llength $reset_inputs] == 0} {
  jx_fail "no unit with a rst input"
}

# Stage flops, one of jx_top per unit input
set top_instance [sta::top_instance]
set stage_flops {}
set stage_names {}
foreach pin $reset_inputs {
  set unit [get_full_name [$pin instance]]
  set starts [get_fanin -to $pin -startpoints_only -flat]
  set names [lsort -unique [lmap start $starts {get_full_name [$start instance]}]]
  if {[llength $names] != 1} {
    jx_fail "rst of $unit driven from [join $names {, }], expected one stage flop"
  }
  set name [lindex $names 0]
  set flop [[lindex $starts 0] instance]
  if {[$flop parent] ne $top_instance || [string match *rst_sync*chain_reg* $name]} {
    jx_fail "rst of $unit driven from $name, expected a stage flop of jx_top"
  }
  if {[lsearch -exact $stage_names $name] >= 0} {
    jx_fail "stage flop $name drives more than one rst input"
  }
  lappend stage_names $name
  lappend stage_flops $flop
}

set stage_data {}
foreach flop $stage_flops {
  foreach pin [get_pins -of_objects $flop -filter "direction == input"] {
    if {![get_property $pin is_register_clock]} {
      lappend stage_data $pin
    }
  }
}
if {[llength $stage_data] != [llength $stage_flops]} {
  jx_fail "[llength $stage_data] data pins on [llength $stage_flops] stage flops"
}

# Synchronizer flop and the released net to the stage
set release_starts [get_fanin -to $stage_data -startpoints_only -flat]
set release_names [lsort -unique [lmap pin $release_starts {get_full_name [$pin instance]}]]
if {[llength $release_names] != 1 || ![string match u_core_rst_sync* [lindex $release_names 0]]} {
  jx_fail "stage flops driven from [join $release_names {, }], expected one flop of u_core_rst_sync"
}
set release_flop [[lindex $release_starts 0] instance]
group_path -name core_reset -from [concat [list $release_flop] $stage_flops]

set release_driver {}
foreach pin [get_pins -of_objects [get_nets -of_objects [lindex $stage_data 0]]] {
  if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq "output"} {
    lappend release_driver $pin
  }
}
if {[llength $release_driver] != 1} {
  jx_fail "[llength $release_driver] drivers of the released net"
}
set release_loads {}
foreach load [get_fanout -from $release_driver -flat -pin_levels 1] {
  if {[get_property $load direction] eq "input"} {
    lappend release_loads [get_full_name $load]
  }
}
foreach pin $stage_data {
  if {[lsearch -exact $release_loads [get_full_name $pin]] < 0} {
    jx_fail "stage flop [get_full_name [$pin instance]] not on the released net"
  }
}

# The synchronizer sets its flops together and shifts zeros in, so rst rises
# only asynchronously and never on a clock edge. Only its fall is timed. The
# stage flops rise and fall on the clock, so both their edges are timed.
set_false_path -rise_through $release_driver

# Each unit times rst from the input delay of constraints.sdc, so the
# release must reach every unit input within that budget
proc jx_unit_sdc_value {name} {
  set file [file join [file dirname [info script]] constraints.sdc]
  set channel [open $file]
  set text [read $channel]
  close $channel
  if {![regexp -line "^set $name +(\[0-9.\]+) *$" $text -> value]} {
    jx_fail "no $name in $file"
  }
  return $value
}
set release_budget [expr {[jx_unit_sdc_value core_out_budget] + [jx_unit_sdc_value wire_margin]}]

# Valid into every ingress and ready into every egress are gated with the
# synchronizer output. The units are still in reset at the first edge after
# the gates open, so these paths have two cycles, as the release through the
# stage flops has. The gated inputs are found forward from the synchronizer
# flop through the cells of jx_top, because a search back from every unit
# input would cross into the driving units.
set gated_units {}
set ingress_units 0
set egress_units 0
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  switch -exact -- [get_property $cell ref_name] {
    jx_ingress {
      incr ingress_units
      lappend gated_units [get_full_name $cell]
    }
    jx_egress {
      incr egress_units
      lappend gated_units [get_full_name $cell]
    }
  }
}
set gated_inputs {}
set visited {}
set frontier [get_pins -of_objects $release_flop -filter "direction == output"]
while {[llength $frontier] > 0} {
  set next {}
  foreach driver $frontier {
    foreach load [get_pins -of_objects [get_nets -of_objects $driver]] {
      set name [get_full_name $load]
      if {[get_property $load direction] ne "input" || [dict exists $visited $name]} {
        continue
      }
      dict set visited $name 1
      set instance [$load instance]
      if {[get_property $load is_hierarchical]} {
        lappend gated_inputs $load
        continue
      }
      if {[$instance parent] ne $top_instance} {
        continue
      }
      set sequential 0
      foreach cell_pin [get_pins -of_objects $instance -filter "direction == input"] {
        if {[get_property $cell_pin is_register_clock]} {
          set sequential 1
        }
      }
      if {$sequential} {
        if {[lsearch -exact $stage_flops $instance] < 0} {
          jx_fail "synchronizer reaches flop [get_full_name $instance] of jx_top, expected only stage flops"
        }
        continue
      }
      lappend next {*}[get_pins -of_objects $instance -filter "direction == output"]
    }
  }
  set frontier $next
}
if {[llength $gated_inputs] == 0} {
  jx_fail "no unit input gated by the synchronizer"
}
if {$ingress_units == 0 || $ingress_units != $egress_units} {
  jx_fail "$ingress_units ingress and $egress_units egress units"
}
set gated_owners [lmap pin $gated_inputs {get_full_name [$pin instance]}]
if {[lsort $gated_owners] ne [lsort $gated_units]} {
  set gated_names [lmap pin $gated_inputs {get_full_name $pin}]
  jx_fail "[llength $gated_inputs] unit inputs gated by the synchronizer ([join $gated_names {, }]),\
    expected one on each of the [llength $gated_units] ingress and egress units"
}
set_multicycle_path -setup 2 -from $release_flop -through $gated_inputs
set_multicycle_path -hold 1 -from $release_flop -through $gated_inputs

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

# Worst slack, total negative slack and failing endpoints of one path group
proc jx_group_slack {group} {
  set worst {}
  set tns 0.0
  set failing 0
  foreach path [find_timing_paths -path_delay max -path_group $group \
                  -group_path_count 1 -endpoint_path_count 1] {
    set worst [get_property $path slack]
  }
  if {$worst eq {}} {
    error "no timed path"
  }
  foreach path [find_timing_paths -path_delay max -path_group $group -slack_max 0 \
                  -group_path_count 1000000 -endpoint_path_count 1] {
    set tns [expr {$tns + [get_property $path slack]}]
    incr failing
  }
  return [list $worst $tns $failing]
}

set out [open $report_dir/${tag}_slack.txt a]
set worst_all {}
foreach clock {clk pclk} {
  if {[catch {
    lassign [jx_group_slack $clock] worst tns failing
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

# ----------------------------------------------------------------------------
# Reset release
# ----------------------------------------------------------------------------
# The release is a falling rst, so fall arrivals are taken. The arrival at
# every unit input is taken at the loads of its stage flop's net inside the
# unit. Before placement the wires are ideal, so every unit sees the arrival
# at the driver of its net under the load of all its inputs.
set out [open $report_dir/${tag}_slack.txt a]
if {[catch {
  # Synchronizer to the stage flops, with a full cycle
  set stage_latest {}
  set stage_slew {}
  foreach pin $stage_data {
    set arrival [get_property $pin arrival_max_fall]
    if {$stage_latest eq {} || $arrival > $stage_latest} {
      set stage_latest $arrival
      set stage_slew [get_property $pin slew_max_fall]
    }
  }
  set stage_slack {}
  foreach path [find_timing_paths -path_delay max -from $release_flop -to $stage_data \
                  -group_path_count 1 -endpoint_path_count 1] {
    set stage_slack [get_property $path slack]
  }
  if {$stage_slack eq {}} {
    error "no timed path to the stage flops"
  }
  puts $out [format "rst   release to stage flops %.1f ps after clk, setup slack %.1f ps, slew %.1f ps" \
               $stage_latest $stage_slack $stage_slew]
  puts $out [format "rst   released net %d stage flops and %d other loads in jx_top, one %s" \
               [llength $stage_data] [expr {[llength $release_loads] - [llength $stage_data]}] \
               [get_property [$release_driver instance] ref_name]]

  # Stage flops to the unit inputs, against the unit input budget
  set latest {}
  set latest_unit {}
  set latest_slew {}
  set most_loads 0
  set most_unit {}
  set unit_load_count 0
  set top_loads 0
  set stage_cells {}
  foreach pin $reset_inputs {
    set unit [get_full_name [$pin instance]]
    set driver {}
    foreach net_pin [get_pins -of_objects [get_nets -of_objects $pin]] {
      if {![get_property $net_pin is_hierarchical] && [get_property $net_pin direction] eq "output"} {
        lappend driver $net_pin
      }
    }
    if {[llength $driver] != 1} {
      error "[llength $driver] drivers of the rst input of $unit"
    }
    lappend stage_cells [get_property [$driver instance] ref_name]
    set loads 0
    foreach load [get_fanout -from $driver -flat -pin_levels 1] {
      if {[get_property $load direction] ne "input"} {
        continue
      }
      if {[string first $unit/ [get_full_name $load]] != 0} {
        incr top_loads
        continue
      }
      incr loads
      set arrival [get_property $load arrival_max_fall]
      if {$latest eq {} || $arrival > $latest} {
        set latest $arrival
        set latest_unit $unit
        set latest_slew [get_property $load slew_max_fall]
      }
    }
    if {$loads == 0} {
      error "no load behind the rst input of $unit"
    }
    incr unit_load_count $loads
    if {$loads > $most_loads} {
      set most_loads $loads
      set most_unit $unit
    }
  }
  set release_slack [expr {$release_budget - $latest}]
  puts $out [format "rst   release to unit inputs %.1f ps after clk, budget %.0f ps, slack %.1f ps, slew %.1f ps at %s" \
               $latest $release_budget $release_slack $latest_slew $latest_unit]
  puts $out [format "rst   stage flops %d for %d unit inputs, driven by %s, %d loads in the units and %d in jx_top, at most %d behind one input (%s)" \
               [llength $stage_flops] [llength $reset_inputs] [join [lsort -unique $stage_cells] {, }] \
               $unit_load_count $top_loads $most_loads $most_unit]
  if {$release_slack < 0} {
    lappend errors [format "reset release reaches the unit inputs %.1f ps after the budget" [expr {-$release_slack}]]
  }

  # The valid and ready outputs are gated in jx_top with the synchronizer
  # output, and in their units with rst, behind registers that are cleared
  # before the release. The units are still in reset in the cycle in which
  # the gate of jx_top opens. constraints.sdc declares the path from rst to
  # them false in the unit runs. The same paths are listed here and then
  # taken out of the release figures.
  set gated_outputs [get_ports -quiet {m_axis_tvalid* s_axis_tready*}]
  set gated_worst {}
  foreach path [find_timing_paths -path_delay max -from [concat [list $release_flop] $stage_flops] \
                  -to $gated_outputs -group_path_count 1 -endpoint_path_count 1] {
    set gated_worst [get_property $path slack]
  }
  if {$gated_worst eq {}} {
    error "no timed path to the reset-gated outputs"
  }
  set sync_ends {}
  foreach path [find_timing_paths -path_delay max -from $release_flop -to $gated_outputs \
                  -group_path_count [expr {2 * [llength $gated_outputs]}] -endpoint_path_count 1] {
    lappend sync_ends [get_full_name [get_property $path endpoint]]
  }
  set sync_gated [llength [lsort -unique $sync_ends]]
  puts $out [format "rst   release to reset-gated outputs slack %.1f ps, %d ports, %d gated by the synchronizer, false in constraints.sdc" \
               $gated_worst [llength $gated_outputs] $sync_gated]
  if {$sync_gated != [llength $gated_outputs]} {
    lappend errors "only $sync_gated of [llength $gated_outputs] reset-gated outputs are gated by the synchronizer"
  }
  set_false_path -from [concat [list $release_flop] $stage_flops] -to $gated_outputs

  # Synchronizer through the gated unit inputs, with two cycles
  set gated_input_worst {}
  foreach path [find_timing_paths -path_delay max -from $release_flop -through $gated_inputs \
                  -group_path_count 1 -endpoint_path_count 1] {
    set gated_input_worst [get_property $path slack]
  }
  if {$gated_input_worst eq {}} {
    error "no timed path through the reset-gated unit inputs"
  }
  puts $out [format "rst   release to reset-gated unit inputs slack %.1f ps in two cycles, %d pins on %d ingress and %d egress units" \
               $gated_input_worst [llength $gated_inputs] $ingress_units $egress_units]

  lassign [jx_group_slack core_reset] worst tns failing
  set worst_end {}
  foreach path [find_timing_paths -path_delay max -path_group core_reset \
                  -group_path_count 1 -endpoint_path_count 1] {
    set worst_end [jx_unit_of [get_property $path endpoint]]
  }
  puts $out [format "rst   release worst setup slack %.1f ps (%s)" $worst $worst_end]
  puts $out [format "rst   release failing endpoints %d" $failing]
  if {$worst_all eq {} || $worst < $worst_all} {
    set worst_all $worst
  }
} message]} {
  lappend errors "reset release: $message"
}
close $out

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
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
