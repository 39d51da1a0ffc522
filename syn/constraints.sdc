# Cuyuni-WS timing constraints, 400 MHz on ASAP7 (times in ps)

set clock_period 2500
set setup_uncertainty 100
set hold_uncertainty 20

# Port budgets: a fifth of the period is spent outside the block on
# inputs and outputs. Minimum delays cover a fast neighbour's hold.
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Clock latency of the neighbouring blocks
# The layout constraints shift every port delay by the neighbours' clock
# latency, because after the tree is built both sides launch and capture
# one insertion delay after the edge. Here our own clock is ideal too, so
# both sides sit at the edge and the shift is zero.
set neighbour_latency 0

# Clock
# Hold uncertainty leaves out jitter, as in the layout. Synthesis does not
# time hold, and the value is kept so that both files read alike.
create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks i_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks i_clk]

# Inputs and outputs
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock i_clk -max [expr {$input_delay_max + $neighbour_latency}] $data_inputs
set_input_delay -clock i_clk -min [expr {$input_delay_min + $neighbour_latency}] $data_inputs
set_output_delay -clock i_clk -max [expr {$output_delay_max - $neighbour_latency}] [all_outputs]
set_output_delay -clock i_clk -min [expr {$output_delay_min - $neighbour_latency}] [all_outputs]

# Reset
# The reset net reaches every control register and is not buffered until
# placement, so before then its delay says nothing about the design. We
# time data pins only and leave the reset path untimed here. Its input
# delays above still apply once the path is timed after buffering.
set_false_path -from [get_ports i_rst_n]
