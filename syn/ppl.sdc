# asap7 libraries count time in picoseconds
set clock_period 3125
set input_max [expr {0.4 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.4 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

# the registers beyond the ports sit behind the clock tree of the top, so port delays count from a virtual clock whose
# source latency stands for its insertion delay; against an ideal source, hold repair buffers every input by the
# unit's own tree latency
set port_clock_latency [expr {0.1 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks clk_port]

# before the clock tree exists the registers get the same latency as the ports
set_clock_latency $port_clock_latency [get_clocks clk]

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
