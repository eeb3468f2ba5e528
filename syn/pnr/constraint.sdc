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

# Port delays are counted from the clock pin of one register of the unit, not
# from the ideal edge. In the full block the neighbouring registers hang on the
# same balanced tree, so once the tree is built they see about the latency of
# this unit's own registers. Timed from the ideal edge, every input was charged
# the whole insertion delay for hold and padded with that much buffering, which
# then broke setup on input paths with logic. Before the tree is built the
# clock is ideal and the figures are those of the ideal edge.
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set reference [get_pins [lindex [lsort $clock_pins] 0]]

# The reference and the other registers differ by the skew of the tree, so
# every budget is tightened by this allowance (the largest unit tree has shown
# 32.4 ps).
set skew_allowance 40.0

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference \
  -max [expr {$input_max + $skew_allowance}] $inputs
set_input_delay -clock clk -reference_pin $reference \
  -min [expr {$input_min - $skew_allowance}] $inputs
set_output_delay -clock clk -reference_pin $reference \
  -max [expr {$output_max + $skew_allowance}] [all_outputs]
set_output_delay -clock clk -reference_pin $reference \
  -min [expr {$output_min - $skew_allowance}] [all_outputs]

# asynchronous inputs
# rst_n comes from the reset synchronizer and kill_pin from the board. Both
# fan out unbuffered until placement, and kill_pin enters through two-flop
# synchronizers, so neither is timed here.
set async_inputs [get_ports -quiet {rst_n kill_pin*}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
