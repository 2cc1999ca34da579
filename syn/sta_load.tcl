# ============================================================================
# sta_load.tcl : libraries, netlist and constraints of a timing run
# ============================================================================

proc jx_fail {message} {
  puts "$::env(JX_TAG) fails: $message"
  exit 1
}

# ----------------------------------------------------------------------------
# Design loader
# ----------------------------------------------------------------------------
# Every step is checked, so that a missing library or netlist, an unlinked
# cell or an unread constraint file ends the run with a failure. Returns the
# leaf cell and RAM macro counts.
proc jx_load_design {} {
  foreach name {JX_LIBS JX_NETLIST JX_TOP JX_SDC JX_REPORT_DIR JX_TAG} {
    if {![info exists ::env($name)]} {
      jx_fail "$name not set"
    }
  }

  # Libraries
  if {[llength $::env(JX_LIBS)] == 0} {
    jx_fail "no libraries"
  }
  foreach lib $::env(JX_LIBS) {
    if {![file readable $lib]} {
      jx_fail "no library at $lib"
    }
    if {[catch {read_liberty $lib} message]} {
      jx_fail "library $lib not read: $message"
    }
  }

  # Netlist
  if {![file readable $::env(JX_NETLIST)]} {
    jx_fail "no netlist at $::env(JX_NETLIST)"
  }
  if {[catch {read_verilog $::env(JX_NETLIST)} message] ||
      [catch {link_design $::env(JX_TOP)} message]} {
    jx_fail "netlist not linked: $message"
  }

  # The linker turns a module it cannot find, a RAM macro whose library is
  # missing included, into an empty black box, so every leaf instance must
  # have a library cell
  set leaf_cells  0
  set macros      0
  set black_boxes {}
  set iterator [sta::leaf_instance_iterator]
  while {[$iterator has_next]} {
    set instance [$iterator next]
    incr leaf_cells
    set cell_name [[$instance cell] name]
    if {[$instance liberty_cell] eq "NULL"} {
      lappend black_boxes "[get_full_name $instance] ($cell_name)"
    } elseif {[string match fake* $cell_name]} {
      incr macros
    }
  }
  $iterator finish
  if {[llength $black_boxes] > 0} {
    jx_fail "[llength $black_boxes] unlinked instances, first [lindex $black_boxes 0]"
  }

  # Constraints, read at global level so that the scripts can use the port
  # groups of the SDC
  if {![file readable $::env(JX_SDC)]} {
    jx_fail "no constraints at $::env(JX_SDC)"
  }
  if {[catch {uplevel #0 [list read_sdc $::env(JX_SDC)]} message]} {
    jx_fail "constraints not read: $message"
  }

  return [list $leaf_cells $macros]
}
