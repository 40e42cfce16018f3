# Greta-SC core constraints, times in ps as the ASAP7 cell libraries give them

set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# Data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# rst_ni is asynchronous and has no defined time against clk, so no path from
# the port is timed. Its release reaches the core flops through the reset
# synchronizer. The delays above stay because every port must carry them.
set_false_path -from [get_ports rst_ni]
