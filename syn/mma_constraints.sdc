# Matrix-multiply-accumulate unit timing constraints, 400 MHz on ASAP7 (times in ps)

# The clock and port budgets are the issue stage's, since the unit shares
# its clock and sits on its MMA port. The unit's layout constraints repeat
# them and must change with this file.
set clock_period 2500
set setup_uncertainty 100
set hold_uncertainty 20

set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Both sides of every port sit at the ideal clock edge in synthesis, so the
# neighbours' clock latency is zero here.
set neighbour_latency 0

# Clock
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
# The reset net is not buffered until placement, so its delay before then
# says nothing about the design. The layout times it as a real path.
set_false_path -from [get_ports i_rst_n]
