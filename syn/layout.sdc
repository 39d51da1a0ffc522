# Cuyuni-WS layout constraints, 400 MHz on ASAP7 (times in ps)

# Clock and port budgets are those of the synthesis constraints, and the
# two files must change together.
set clock_period 2500
set clock_uncertainty 100

set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Clock
create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_uncertainty [get_clocks i_clk]

# Inputs and outputs
# Port delays count from the clock edge at i_clk, as if the blocks around
# us had no clock tree. This is the safe reading while the neighbours'
# trees are unknown, but hold at every input then also takes the whole
# latency of our own tree (some 300 to 450 ps), which must be padded.
#
# The reset is timed here like any other input. The layout buffers its net
# after placement, so from then on its setup and hold at every control
# register are real paths. Before buffering the port drives its loads
# ideally and the path adds no delay.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock i_clk -max $input_delay_max $data_inputs
set_input_delay -clock i_clk -min $input_delay_min $data_inputs
set_output_delay -clock i_clk -max $output_delay_max [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min [all_outputs]
