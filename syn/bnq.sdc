# CLOCK
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# INPUTS
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs

# OUTPUTS
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min -50 [all_outputs]

# RESET
# rst_n is asserted asynchronously and released through the two-flop reset synchronizer,
# so no path from the port is timed. The release is timed from the synchronizer onwards.
set_false_path -from [get_ports rst_n]
