# Timing constraints of tbt_top, in ps as the ASAP7 libraries count time
set clock_period 2560

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays with separate minimum and maximum values, first for every port
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] [all_inputs -no_clocks]
set_input_delay -clock clk -min 20 [all_inputs -no_clocks]
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# The feed verdict is formed in the cycle its FCS word is on the port, so the
# receive pins must arrive early in the cycle
set feed_inputs [get_ports {feed_*rxd* feed_*rxc*}]
set_input_delay -clock clk -max [expr {0.08 * $clock_period}] $feed_inputs
set_input_delay -clock clk -min 20 $feed_inputs

# Here rst_n is the chip's asynchronous reset and reaches only the flops of
# tbt_reset_sync, which retime its release to clk. The release that the units see
# is launched by the synchronizer's last flop and stays timed.
set_false_path -from [get_ports rst_n]
