# 400 MHz at the slow corner; times in picoseconds
create_clock -name clk -period 2500 [get_ports clk]
set_input_delay  -clock clk -max 500 [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -min 50  [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 50  [all_outputs]
