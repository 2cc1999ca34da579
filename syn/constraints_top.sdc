# ============================================================================
# constraints_top.sdc : clocks and port delays of the whole jx_top
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks (ps)
# ----------------------------------------------------------------------------
set clk_period   1667
set apb_period   3600

create_clock -name clk  -period $clk_period [get_ports clk]
create_clock -name pclk -period $apb_period [get_ports pclk]

# The APB to core handshake in jx_ctrl passes through two-flop synchronizers
# with bundled address and data, so no path between the clocks is timed. The
# bound on the bundled words is checked in the unit run of jx_ctrl.
set_clock_groups -name core_apb_async -asynchronous \
  -group [get_clocks clk] -group [get_clocks pclk]

# pclk may have a duty cycle of 40% to 60%, so a path between its rising
# and falling edges is timed on 40% of the period
set apb_duty_margin [expr {$apb_period / 10}]
set_clock_uncertainty -setup -rise_from [get_clocks pclk] -fall_to [get_clocks pclk] $apb_duty_margin
set_clock_uncertainty -setup -fall_from [get_clocks pclk] -rise_to [get_clocks pclk] $apb_duty_margin

# ----------------------------------------------------------------------------
# Port delays (ps)
# ----------------------------------------------------------------------------
# The delays apply at the ports of jx_top only. The unit budgets of
# constraints.sdc are left out, because every path between two units is
# timed in full here.
#
# The AXI, flow-control and interrupt ports are given the core budget of
# doc/architecture.rst section 2.4. Logic beside the switch on the same
# clock can then be built to the same rule as the units: it drives the
# switch within 400 ps of the clock plus 100 ps of wire, and has the rest
# of the cycle after the switch's outputs are valid at 400 ps. The minimum
# delays follow the hold rule of the units. The switch assumes that its
# inputs hold for 40 ps, and it holds its outputs for 40 ps plus the 50 ps
# clock skew margin, because the logic beside it sits on its own branch of
# the clock tree. The APB values are those of the unit runs.
set clock_skew_margin 50
set core_in_max       500
set core_in_min       40
set core_out_max      [expr {$clk_period - 400}]
set core_out_min      [expr {-($core_in_min + $clock_skew_margin)}]
set apb_in_max        1080
set apb_in_min        100
set apb_out_max       1080
set apb_out_min       -100

set apb_inputs   [get_ports {psel penable pwrite paddr* pwdata*}]
set apb_outputs  [get_ports {prdata* pready pslverr}]
set core_async   [get_ports {rst_n slot_sync}]
set apb_async    [get_ports presetn]
set core_inputs  [get_ports {s_axis_tdata* s_axis_tvalid* s_axis_tlast* s_axis_tuser* \
                             m_axis_tready* credit_return*}]
set core_outputs [get_ports {s_axis_tready* m_axis_tdata* m_axis_tvalid* m_axis_tlast* \
                             m_axis_tuser* xoff* irq}]

set_input_delay  -max $core_in_max  -clock clk  $core_inputs
set_input_delay  -min $core_in_min  -clock clk  $core_inputs
set_output_delay -max $core_out_max -clock clk  $core_outputs
set_output_delay -min $core_out_min -clock clk  $core_outputs

set_input_delay  -max $apb_in_max   -clock pclk $apb_inputs
set_input_delay  -min $apb_in_min   -clock pclk $apb_inputs
set_output_delay -max $apb_out_max  -clock pclk $apb_outputs
set_output_delay -min $apb_out_min  -clock pclk $apb_outputs

# Asynchronous inputs get delays so that every port is constrained
set_input_delay  -max $core_in_max  -clock clk  $core_async
set_input_delay  -min $core_in_min  -clock clk  $core_async
set_input_delay  -max $apb_in_max   -clock pclk $apb_async
set_input_delay  -min $apb_in_min   -clock pclk $apb_async

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# The resets only assert their synchronizers asynchronously, and slot sync
# enters the slot timer through a two-flop synchronizer.
set_false_path -from [concat $core_async $apb_async]
