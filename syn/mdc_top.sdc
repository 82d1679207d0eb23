# Mordent-DMC timing constraints (ASAP7 times are in ps)

set clock_period 1666
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Give the outside world a third of the cycle on each side
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 550 $data_inputs
set_input_delay -clock clk -min 30 $data_inputs
set_output_delay -clock clk -max 550 [all_outputs]
set_output_delay -clock clk -min 30 [all_outputs]
