# CLOCK
# A unit without a clock port (the combinational bnq_mlp_count) gets a virtual clock of the same
# period, so that the port delays below time it from its inputs to its outputs.
set clock_period 2500
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clock_period $clock_ports
} else {
  create_clock -name clk -period $clock_period
}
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
# A unit laid out on its own takes the same exception where it has the port, and a unit
# without one (a datapath stage that is never reset) has nothing to except.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
