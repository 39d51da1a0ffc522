# Matrix-multiply-accumulate unit layout constraints, 400 MHz on ASAP7 (times in ps)

# Clock and port budgets are those of the unit's synthesis constraints, and
# the two files must change together.
set clock_period 2500
set setup_uncertainty 100
set hold_uncertainty 20

set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Clock latency of the neighbouring blocks
# The issue stage hangs off the same clock tree, so it launches our inputs
# and captures our outputs one insertion delay after the edge. Every port's
# minimum and maximum delay is shifted by one figure, kept at or below the
# smallest insertion delay of our own tree at either corner, which the
# layout report checks. The unit's tree is smaller than the other blocks',
# so it takes 100 ps where they take 150 ps.
set neighbour_latency 100

# Clock
# Hold gets its own uncertainty, without jitter, which does not touch a
# check that launches and captures on the same edge.
create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks i_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks i_clk]

# Inputs and outputs
# The reset is timed like any other input. The layout buffers its net after
# placement, so from then on it is a real path to every control register.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock i_clk -max [expr {$input_delay_max + $neighbour_latency}] $data_inputs
set_input_delay -clock i_clk -min [expr {$input_delay_min + $neighbour_latency}] $data_inputs
set_output_delay -clock i_clk -max [expr {$output_delay_max - $neighbour_latency}] [all_outputs]
set_output_delay -clock i_clk -min [expr {$output_delay_min - $neighbour_latency}] [all_outputs]
