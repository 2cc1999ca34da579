# ============================================================================
# signoff.tcl : per-corner slack, cell and routing figures of a layout
# ============================================================================

# Sourced by the flow after its final report. An error is written to the
# report instead of stopping the flow, so the report script fails on it.
set jx_report [file join $::env(REPORTS_DIR) 6_jx_signoff.rpt]
set jx_out [open $jx_report w]

proc jx_signoff {out} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]

  # Cells and area
  set physical_only [find_physical_only_masters]
  set cells 0
  set macros 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[lsearch -exact $physical_only [$master getName]] >= 0} {
      continue
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
    if {[$master isBlock]} {
      incr macros
    } else {
      incr cells
    }
  }
  puts $out [format "%-28s %d" "standard cells" $cells]
  puts $out [format "%-28s %d" "macros" $macros]
  puts $out [format "%-28s %.1f" "cell area um2" $area]

  # Unrouted nets
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $out [format "%-28s %d" "unrouted nets" $unrouted]

  # Worst slack per corner
  foreach name [sta::scenes] {
    set scene [sta::find_scene $name]
    foreach {check min_max} {setup max hold min} {
      set slack [sta::format_time [sta::worst_slack_scene $scene $min_max] 1]
      puts $out [format "%-28s %s" "$name $check worst slack ps" $slack]
    }
  }
}

if {[catch {jx_signoff $jx_out} jx_error]} {
  puts $jx_out "error $jx_error"
}
close $jx_out
