# Cuyuni-WS timing constraints, 400 MHz on ASAP7 (times in ps)

set clock_period 2500
set clock_uncertainty 100

# Port budgets: a fifth of the period is spent outside the block on
# inputs and outputs. Minimum delays cover a fast neighbour's hold.
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

# Clock
create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_uncertainty [get_clocks i_clk]

# Inputs and outputs
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock i_clk -max $input_delay_max $data_inputs
set_input_delay -clock i_clk -min $input_delay_min $data_inputs
set_output_delay -clock i_clk -max $output_delay_max [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min [all_outputs]

# Reset
# The reset net reaches every control register and is not buffered until
# placement, so before then its delay says nothing about the design. We
# time data pins only and leave the reset path untimed here. Its input
# delays above still apply once the path is timed after buffering.
set_false_path -from [get_ports i_rst_n]
