set clk_period 1739
set tree_latency 250
set input_delay_max 348
set input_delay_min 20
set output_delay_max 348
set output_delay_min -20

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# The neighbors sit on the same clock tree, so ports are timed against a virtual clock
# that arrives with the expected insertion delay of the tree. Before clock tree
# synthesis the block's own clock is given the same latency, so the two agree.
create_clock -name io_clock -period $clk_period
set_clock_latency -source $tree_latency [get_clocks io_clock]
set_clock_latency $tree_latency [get_clocks core_clock]

# ports
# Neighbors are registered on the same clock. The maximum delays leave them a fifth of
# the period, and the minimum delays stand for their clock to output time and their
# hold time.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock io_clock -max $input_delay_max $data_inputs
set_input_delay -clock io_clock -min $input_delay_min $data_inputs
set_output_delay -clock io_clock -max $output_delay_max [all_outputs]
set_output_delay -clock io_clock -min $output_delay_min [all_outputs]
