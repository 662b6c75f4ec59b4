# 400 MHz at the slow corner; times in picoseconds
create_clock -name clk -period 2500 [get_ports clk]

# The ports are timed against a virtual copy of the clock whose source latency
# stands for the tree that reaches the registers on the other side of them.
# The level above has no layout yet, so 150 ps is taken from this layout's
# own tree, which reaches its registers and RAM macros 139 to 160 ps late.
create_clock -name clk_port -period 2500
set_clock_latency -source 150 [get_clocks clk_port]

set data_in [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk_port -max 500 $data_in
set_input_delay  -clock clk_port -min 50  $data_in
set_output_delay -clock clk_port -max 500 [all_outputs]
set_output_delay -clock clk_port -min 50  [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 2 [all_outputs]
