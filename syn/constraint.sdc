set clk_period 1739
set input_delay_max 348
set input_delay_min 20
set output_delay_max 348
set output_delay_min -20

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# The neighbors' flops sit on the block's own clock tree, so the ports are timed against
# the clock at a flop of the block. Once clocks are propagated its arrival follows the
# tree at each corner, and before that it is the ideal edge, as at every other flop.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
if { [llength $clock_pins] == 0 } {
  error "constraint.sdc: no flop to take the port clock from"
}
set reference_pin [get_pins [lindex [lsort $clock_pins] 0]]

# ports
# Neighbors are registered on the same clock. The maximum delays leave them a fifth of
# the period, and the minimum delays stand for their clock to output time and their
# hold time.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -reference_pin $reference_pin -max $input_delay_max $data_inputs
set_input_delay -clock core_clock -reference_pin $reference_pin -min $input_delay_min $data_inputs
set_output_delay -clock core_clock -reference_pin $reference_pin -max $output_delay_max [all_outputs]
set_output_delay -clock core_clock -reference_pin $reference_pin -min $output_delay_min [all_outputs]
