set clk_period 2222

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# INPUTS
# An APB or AXI partner launches from a flop and may use 30% of the period.
# The reset comes from a synchronizer flop and gets the same delays. The
# minimum stands for a short partner path so that hold is checked at the
# boundary.
set input_max [expr {0.3 * $clk_period}]
set input_min 50
set port_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $port_inputs
set_input_delay -clock clk -min $input_min $port_inputs

# OUTPUTS
# The partner's input logic and setup may take 30% of the period, and its
# shortest path is taken as 50 ps.
set output_max [expr {0.3 * $clk_period}]
set output_min 50

set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
