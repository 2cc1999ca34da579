# ============================================================================
# constraints.sdc : clocks and port delays of Jiuhua-XBAR
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks (ps)
# ----------------------------------------------------------------------------
set clk_period   1667
set apb_period   3600

create_clock -name clk -period $clk_period [get_ports clk]

# The APB clock exists only in the runs of jx_ctrl and jx_top
set apb_clock_port  [get_ports -quiet pclk]
set apb_clock_group core_apb_async
if {[llength $apb_clock_port] > 0} {
  create_clock -name pclk -period $apb_period $apb_clock_port

  # The APB to core handshake in jx_ctrl passes request and acknowledge
  # through two-flop synchronizers and holds the bundled address and data
  # stable until the far side has sampled them, so no path between the two
  # clocks is timed.
  set_clock_groups -name $apb_clock_group -asynchronous \
    -group [get_clocks clk] -group [get_clocks pclk]

  # pclk may have a duty cycle of 40% to 60%, so a path between its rising
  # and falling edges is timed on 40% of the period
  set apb_duty_margin [expr {$apb_period / 10}]
  set_clock_uncertainty -setup -rise_from [get_clocks pclk] -fall_to [get_clocks pclk] $apb_duty_margin
  set_clock_uncertainty -setup -fall_from [get_clocks pclk] -rise_to [get_clocks pclk] $apb_duty_margin
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
# prst is the synchronized APB reset at the ports of jx_ctrl, and every load
# of it is a pclk flop, so it is an APB input like the bus
set apb_patterns   {presetn prst psel penable pwrite paddr* pwdata* prdata* pready pslverr}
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
  set name [get_full_name $port]
  if {[jx_match_any $name $apb_patterns]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# ----------------------------------------------------------------------------
# Port delays (ps)
# ----------------------------------------------------------------------------
# Every port of a unit faces a flop of a neighbouring unit on the same clock
# tree, so port delays are taken from the clock arrival at one of the unit's
# own flops (-reference_pin). From the ideal edge, a minimum input delay has
# to cover the whole clock insertion delay (125 to 260 ps at WC), which the
# hold repair cannot buffer within the flow's limit. Before CTS the clock is
# ideal and the reference adds nothing. A unit with no flop on a clock keeps
# the ideal edge.
#
# The minimum delays are one budget plus a skew margin. A receiving unit
# assumes that its inputs hold for 40 ps after its own clock arrives, and a
# driving unit holds its outputs for 40 ps plus clock_skew_margin after its
# own clock (clock-to-Q alone is about 50 ps at BC and 100 ps at WC), so a
# receiver clock up to the margin later than the driver's still meets hold.
# The margin is the flop clock spread of the routed jx_mid_buf (298 to
# 343 ps after the clock input at WC, 45 ps) rounded up, for a port launched
# from a flop and captured by a flop. It does not cover an input written
# straight into a RAM macro (the copies into jx_mid_buf and the delivered
# words into jx_output), where the macro clocks spread by 74 ps, nor a skew
# between two units larger than the spread inside one, which only a layout
# of the whole design can show.
#
# The maximum delays add up to the clock. A driving unit must have each output
# valid within core_out_budget after its clock, so its output delay is the
# rest of the period. A receiving unit sees that budget plus wire_margin for
# the wire and the top-level gathering between the units, so for every
# connection the output delay plus the input delay is the period plus
# wire_margin.
set core_out_budget   400
set wire_margin       100
set clock_skew_margin 50
set core_out_max      [expr {$clk_period - $core_out_budget}]
set core_in_max       [expr {$core_out_budget + $wire_margin}]
set core_in_min       40

# Skew exists only between propagated clock trees. The unit runs of make
# synth time ideal clocks and set jx_ideal_clocks, so they hold the outputs
# to the hold budget alone, and every layout stage adds the margin.
if {[info exists ::jx_ideal_clocks] && $::jx_ideal_clocks} {
  set core_out_min [expr {-$core_in_min}]
} else {
  set core_out_min [expr {-($core_in_min + $clock_skew_margin)}]
}

# Each APB budget is 30% of the pclk period (1,080 of 3,600 ps), and the
# hold values do not scale with the period
set apb_in_max    1080
set apb_in_min    100
set apb_out_max   1080
set apb_out_min   -100

proc jx_reference_pin {clock_name} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins -clock [get_clocks $clock_name]] {
    lappend names [get_full_name $pin]
  }
  if {[llength $names] == 0} {
    return {}
  }
  return [list -reference_pin [get_pins [lindex [lsort $names] 0]]]
}

proc jx_port_delays {clock_name inputs outputs in_max in_min out_max out_min} {
  set reference [jx_reference_pin $clock_name]
  if {[llength $inputs] > 0} {
    set_input_delay  -max $in_max  -clock $clock_name {*}$reference $inputs
    set_input_delay  -min $in_min  -clock $clock_name {*}$reference $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $out_max -clock $clock_name {*}$reference $outputs
    set_output_delay -min $out_min -clock $clock_name {*}$reference $outputs
  }
}

jx_port_delays clk $core_inputs $core_outputs $core_in_max $core_in_min $core_out_max $core_out_min

if {[llength $apb_clock_port] > 0} {
  jx_port_delays pclk $apb_inputs $apb_outputs $apb_in_max $apb_in_min $apb_out_max $apb_out_min
}

# Asynchronous inputs get delays so that every port is constrained
jx_port_delays clk $async_inputs {} $core_in_max $core_in_min 0 0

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

# In a unit run, rst is the output of the core reset synchronizer. The AXI
# valid and ready outputs are gated with it, so they fall as soon as the
# reset asserts asynchronously. The registers behind the gate are cleared
# before the reset is released, so the release never changes these outputs
# and the path from rst to them is not timed.
set unit_reset [get_ports -quiet rst]
set reset_gated_outputs [get_ports -quiet {m_axis_tvalid s_axis_tready}]
if {[llength $unit_reset] > 0 && [llength $reset_gated_outputs] > 0} {
  set_false_path -from $unit_reset -to $reset_gated_outputs
}

# Slot sync comes from another fabric plane with no phase relation to clk
# and enters the slot timer through a two-flop synchronizer.
set sync_inputs [get_ports -quiet slot_sync]
if {[llength $sync_inputs] > 0} {
  set_false_path -from $sync_inputs
}

# The bundled words of the register handshake (hs_addr, hs_wdata and
# hs_write towards the core, hs_rdata and hs_err back) must settle before the
# synchronized flag that qualifies them, two cycles of the receiving clock
# later, so they are bounded to one clk period from their launching flop.
# OpenSTA keeps a path between asynchronous clock groups out of every check,
# a maximum delay included, so the groups above are lifted in the runs that
# have pclk and every other path between the two clocks is declared false
# again. The group is lifted by its own name, because the -all form of
# unset_clock_groups fails in the OpenSTA of the flow.
if {[llength $apb_clock_port] > 0} {
  unset_clock_groups -asynchronous -name $apb_clock_group

  set handshake_request  [get_cells -quiet -hierarchical {*u_apb.hs_addr* *u_apb.hs_wdata* *u_apb.hs_write*}]
  set handshake_response [get_cells -quiet -hierarchical {*u_regs.hs_rdata* *u_regs.hs_err*}]
  set core_sync_flops    [get_cells -quiet -hierarchical {*u_regs.u_req_sync.chain_reg* *u_regs.u_echo_sync.chain_reg*}]
  set apb_sync_flops     [get_cells -quiet -hierarchical {*u_apb.u_ack_sync.chain_reg* *u_apb.u_core_rst_sync.chain_reg*}]

  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  if {[llength $core_sync_flops] > 0} {
    set_false_path -from [get_clocks pclk] -to $core_sync_flops
  }
  if {[llength $apb_sync_flops] > 0} {
    set_false_path -from [get_clocks clk] -to $apb_sync_flops
  }
  if {[llength $core_inputs] > 0} {
    set_false_path -from $core_inputs -to [get_clocks pclk]
  }
  if {[llength $apb_inputs] > 0} {
    set_false_path -from $apb_inputs -to [get_clocks clk]
  }
  if {[llength $core_outputs] > 0} {
    set_false_path -from [get_clocks pclk] -to $core_outputs
  }
  if {[llength $apb_outputs] > 0} {
    set_false_path -from [get_clocks clk] -to $apb_outputs
  }
  if {[llength $handshake_request] > 0} {
    set_max_delay -ignore_clock_latency -from $handshake_request -to [get_clocks clk] $clk_period
  }
  if {[llength $handshake_response] > 0} {
    set_max_delay -ignore_clock_latency -from $handshake_response -to [get_clocks pclk] $clk_period
  }
}
