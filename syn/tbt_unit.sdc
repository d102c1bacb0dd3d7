# Timing constraints of a unit of tbt_top laid out alone, in ps as the ASAP7 libraries count time
set clock_period 2560

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays with separate minimum and maximum values, first for every port
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] [all_inputs -no_clocks]
set_input_delay -clock clk -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The receive MAC forms the feed verdict in the cycle its FCS word is on the
# port, so its receive pins must arrive early in the cycle
set feed_inputs [get_ports {feed_*rxd* feed_*rxc*}]
set_input_delay -clock clk -max [expr {0.08 * $clock_period}] $feed_inputs
set_input_delay -clock clk -min 20 $feed_inputs

# Reset release
# A unit's rst_n is the last flop of tbt_reset_sync in tbt_top, so its release
# is a register path and the recovery and removal checks of the unit's flops are
# timed against clk. The maximum is that flop's clock-to-Q through the inverter
# behind its QN at WC (126 ps into 2 fF, taken as 130) plus a quarter of the
# period for the top-level reset tree, which crosses the block to every unit.
# The minimum is the same launch at BC (54 ps, taken as 50) with no tree, as for
# a unit placed beside the synchronizer.
set reset_launch_max 130
set reset_launch_min 50
set_input_delay -clock clk -max [expr {$reset_launch_max + 0.25 * $clock_period}] [get_ports rst_n]
set_input_delay -clock clk -min $reset_launch_min [get_ports rst_n]
