# Unit layout constraints (ASAP7 times are in ps)

set clock_period 1666
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Give the neighbouring units a third of the cycle on each side
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 550 $data_inputs
set_input_delay -clock clk -min 30 $data_inputs
set_output_delay -clock clk -max 550 [all_outputs]
set_output_delay -clock clk -min 30 [all_outputs]
