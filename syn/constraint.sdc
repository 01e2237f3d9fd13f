set clk_period 2222

# CLOCKS
# The partners that launch into the ports and capture from them sit on the
# chip's clock tree, which is balanced to the engine's own sinks. Their
# clock is the virtual clock clk_port, whose source latency stands for the
# partner's insertion delay: no later than the earliest median insertion
# delay to flip-flops among the laid-out units, and no earlier than the
# latest, both taken at WC after extraction. The same figures apply at BC,
# where every tree is faster, so BC hold at the outputs is checked against
# a partner later than it would be. A source latency is kept when the flow
# propagates the clocks after clock tree synthesis.
set partner_latency_min 150
set partner_latency_max 280

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name clk_port -period $clk_period
set_clock_latency -source -min $partner_latency_min [get_clocks clk_port]
set_clock_latency -source -max $partner_latency_max [get_clocks clk_port]

# Before clock tree synthesis the engine's clock takes the middle of the
# range as one ideal latency. A range on clk itself would put the late
# figure at the launch and the early one at the capture of every internal
# path and take the whole spread from each of them.
set_clock_latency [expr {($partner_latency_min + $partner_latency_max) / 2}] [get_clocks clk]

# Cycle-to-cycle jitter of the chip's clock
set_clock_uncertainty -setup 20 [get_clocks {clk clk_port}]

# INPUTS
# An APB or AXI partner launches from a flop and may use 30% of the period.
# The reset comes from a synchronizer flop and gets the same delays. The
# minimum stands for a short partner path so that hold is checked at the
# boundary.
set input_max [expr {0.3 * $clk_period}]
set input_min 50
set port_inputs [all_inputs -no_clocks]

set_input_delay -clock clk_port -max $input_max $port_inputs
set_input_delay -clock clk_port -min $input_min $port_inputs

# A partner flop's output stage drives every input
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port_inputs

# OUTPUTS
# The partner's input logic and setup may take 30% of the period, and its
# shortest path is taken as 50 ps.
set output_max [expr {0.3 * $clk_period}]
set output_min 50

set_output_delay -clock clk_port -max $output_max [all_outputs]
set_output_delay -clock clk_port -min $output_min [all_outputs]

# A few gate inputs and a short wire on the partner's side (fF)
set_load 4 [all_outputs]
