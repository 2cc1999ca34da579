# ============================================================================
# constraints.sdc : clocks and port delays of Jiuhua-XBAR
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks (ps)
# ----------------------------------------------------------------------------
set clk_period   1667
set apb_period   10000

create_clock -name clk -period $clk_period [get_ports clk]

# The APB clock exists only at the top level, not in unit runs
set apb_clock_port [get_ports -quiet pclk]
if {[llength $apb_clock_port] > 0} {
  create_clock -name pclk -period $apb_period $apb_clock_port

  # The APB to core handshake in jx_ctrl passes request and acknowledge
  # through two-flop synchronizers and holds the bundled address and data
  # stable until the far side has sampled them, so no path between the two
  # clocks is timed.
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
set apb_patterns   {presetn psel penable pwrite paddr* pwdata* prdata* pready pslverr}
set async_patterns {rst_n slot_sync}
set clock_patterns {clk pclk}

proc jx_match_any {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set apb_inputs   {}
set async_inputs {}
set core_inputs  {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[jx_match_any $name $clock_patterns]} {
    continue
  } elseif {[jx_match_any $name $apb_patterns]} {
    lappend apb_inputs $port
  } elseif {[jx_match_any $name $async_patterns]} {
    lappend async_inputs $port
  } else {
    lappend core_inputs $port
  }
}

set apb_outputs  {}
set core_outputs {}
foreach port [all_outputs] {
  if {[jx_match_any [get_full_name $port] $apb_patterns]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# ----------------------------------------------------------------------------
# Port delays (ps)
# ----------------------------------------------------------------------------
set core_in_max   500
set core_in_min   50
set core_out_max  500
set core_out_min  0
set apb_in_max    3000
set apb_in_min    100
set apb_out_max   3000
set apb_out_min   0

set_input_delay  -max $core_in_max  -clock clk $core_inputs
set_input_delay  -min $core_in_min  -clock clk $core_inputs
set_output_delay -max $core_out_max -clock clk $core_outputs
set_output_delay -min $core_out_min -clock clk $core_outputs

if {[llength $apb_clock_port] > 0} {
  set_input_delay  -max $apb_in_max  -clock pclk $apb_inputs
  set_input_delay  -min $apb_in_min  -clock pclk $apb_inputs
  set_output_delay -max $apb_out_max -clock pclk $apb_outputs
  set_output_delay -min $apb_out_min -clock pclk $apb_outputs
}

# Asynchronous inputs get delays so that every port is constrained
if {[llength $async_inputs] > 0} {
  set_input_delay -max $core_in_max -clock clk $async_inputs
  set_input_delay -min $core_in_min -clock clk $async_inputs
}

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# The reset inputs only assert the reset synchronizers asynchronously, and
# release leaves those synchronizers on their own clock, so the path from
# the pin is not timed.
set reset_inputs [get_ports -quiet {rst_n presetn}]
if {[llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}

# Slot sync comes from another fabric plane with no phase relation to clk
# and enters the slot timer through a two-flop synchronizer.
set sync_inputs [get_ports -quiet slot_sync]
if {[llength $sync_inputs] > 0} {
  set_false_path -from $sync_inputs
}
