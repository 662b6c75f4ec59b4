# 400 MHz at the slow corner; times in picoseconds
create_clock -name clk -period 2500 [get_ports clk]

set data_in [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -max 500 $data_in
set_input_delay  -clock clk -min 50  $data_in
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 50  [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 2 [all_outputs]
