# times in picoseconds, the unit of the ASAP7 libraries

# clock
set clock_period 2560.0
create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
# A unit's neighbours launch from and capture into registers on clk, so each
# side of a port is given 30% of the period and the unit keeps the other 70%.
# The minimum input delay is the fastest clock-to-output of a neighbouring
# register, and the minimum output delay leaves no hold margin at the receiver.
set input_max [expr {0.30 * $clock_period}]
set input_min 20.0
set output_max [expr {0.30 * $clock_period}]
set output_min 0.0

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# asynchronous inputs
# rst_n comes from the reset synchronizer and kill_pin from the board. Both
# fan out unbuffered until placement, and kill_pin enters through two-flop
# synchronizers, so neither is timed here.
set async_inputs [get_ports -quiet {rst_n kill_pin*}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
