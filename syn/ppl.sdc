# asap7 libraries count time in picoseconds
set clock_period 3125
set input_max [expr {0.4 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.4 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

# The registers beyond the ports sit behind the clock tree of the top, so port delays count from a virtual clock whose
# source latency stands for their insertion delay. One set of constraints serves both corners, so the late value is
# that of a slow tree and the early value lies below the shallowest tree of any unit at the fast corner (81 ps or more
# in the dump engine), and every check takes the worse of the two. Against an ideal source, hold repair would buffer
# every input by the unit's own tree latency.
set port_clock_late [expr {0.1 * $clock_period}]
set port_clock_early 75

# clock uncertainty
set source_jitter 50
set skew_margin_setup 50
set skew_margin_hold 40

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period
set_clock_latency -source -late $port_clock_late [get_clocks clk_port]
set_clock_latency -source -early $port_clock_early [get_clocks clk_port]

# Setup takes the cycle jitter of the clock source and a margin for skew and on-chip variation that the tree and the
# corner libraries do not show. Hold compares one edge with itself, so it takes no jitter, only the margin.
set_clock_uncertainty -setup [expr {$source_jitter + $skew_margin_setup}] [get_clocks {clk clk_port}]
set_clock_uncertainty -hold $skew_margin_hold [get_clocks {clk clk_port}]

# before the clock tree exists the registers get the same latency as the ports
set_clock_latency $port_clock_late [get_clocks clk]

# port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_port -max $input_max $data_inputs
set_input_delay -clock clk_port -min $input_min $data_inputs
set_output_delay -clock clk_port -max $output_max [all_outputs]
set_output_delay -clock clk_port -min $output_min [all_outputs]

# power_fail comes straight from the PMIC comparator and only feeds a two-stage synchronizer, so it has no
# timing relation to clk
set power_fail [get_ports -quiet power_fail]
if {[llength $power_fail] > 0} {
  set_false_path -from $power_fail
}
