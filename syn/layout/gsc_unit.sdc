# Greta-SC unit constraints for layout, times in ps as the ASAP7 cell libraries give them

set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# In the core, a unit's ports face flops of other units on the same clock
# tree. The port delays are therefore given against a virtual clock, which
# the layout flow gives the latency of the unit's own tree at each corner
# once it is built (corner_modes.tcl).
# Against the ideal edge of clk, a tree of 700 ps would be charged in full to
# every output's setup and every input's hold.
create_clock -name clk_ports -period $clock_period

# Data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max $input_max $data_inputs
set_input_delay -clock clk_ports -min $input_min $data_inputs
set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# In the core, rst_ni comes from the reset synchronizer, so its recovery and
# removal are real checks. Until placement buffers the net, though, it fans
# out unbuffered to every flop, and we time data pins only. The exception is
# lifted before the clock tree is built (time_reset.tcl).
set_false_path -from [get_ports rst_ni]
