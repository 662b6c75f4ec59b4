# 400 MHz at the slow corner; times in picoseconds
set period 2500
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $period $clock_ports
}

# Every port of a unit meets a register of a neighbouring unit, whose clock
# comes through the same tree of the instance as the unit's own registers. The
# ports are therefore timed against a virtual clock whose source latency
# stands for that tree. The layout sets this latency to the arrival of the
# tree at the unit's registers once the tree is built, so a port's min delay
# is no longer taken against an ideal clock that the registers see hundreds
# of picoseconds later, which asked for thousands of hold buffers.
create_clock -name clk_port -period $period
set_clock_latency -source 0 [get_clocks clk_port]

# port budget: a fifth of the period outside the unit, and 50 ps for hold
set data_in [delete_from_list [all_inputs] $clock_ports]
set_input_delay  -clock clk_port -max 500 $data_in
set_input_delay  -clock clk_port -min 50  $data_in
set_output_delay -clock clk_port -max 500 [all_outputs]
set_output_delay -clock clk_port -min 50  [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 2 [all_outputs]
