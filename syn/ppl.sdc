# asap7 libraries count time in picoseconds
set clock_period 3125
set input_max [expr {0.4 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.4 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# power_fail comes straight from the PMIC comparator and only feeds a two-stage synchronizer, so it has no
# timing relation to clk
set power_fail [get_ports -quiet power_fail]
if {[llength $power_fail] > 0} {
  set_false_path -from $power_fail
}
