# Cuyuni-WS layout constraints, 400 MHz on ASAP7 (times in ps)

# Clock and port budgets are those of the synthesis constraints, and the
# two files must change together.
set clock_period 2500
set setup_uncertainty 100
set hold_uncertainty 20

set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Clock latency of the neighbouring blocks
# They hang off the same clock tree as we do, so they launch our inputs and
# capture our outputs one insertion delay after the edge at i_clk, not at
# the edge itself. We model that with one figure, kept at or below the
# smallest insertion delay that our own tree reaches at either corner, and
# shift the minimum and maximum delay of every port by it alike. No port
# then gains hold time without giving up as much setup time, or the other
# way round. The layout report of make pnr fails if the figure is larger
# than the insertion delay it measures.
set neighbour_latency 150

# Clock
# Hold gets its own uncertainty. Once the tree is built the skew is timed
# as it is, and jitter does not touch a hold check, which launches and
# captures on the same edge. What is left covers extraction and on-chip
# variation.
create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks i_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks i_clk]

# Inputs and outputs
# Until the tree is built our own clock is ideal, so placement times the
# inputs tighter and the outputs looser by the neighbour latency. From the
# tree on, and at sign-off, the clock is propagated and both sides carry a
# tree again.
#
# The reset is timed here like any other input. The layout buffers its net
# after placement, so from then on its setup and hold at every control
# register are real paths. Before buffering the port drives its loads
# ideally and the path adds no delay.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock i_clk -max [expr {$input_delay_max + $neighbour_latency}] $data_inputs
set_input_delay -clock i_clk -min [expr {$input_delay_min + $neighbour_latency}] $data_inputs
set_output_delay -clock i_clk -max [expr {$output_delay_max - $neighbour_latency}] [all_outputs]
set_output_delay -clock i_clk -min [expr {$output_delay_min - $neighbour_latency}] [all_outputs]
