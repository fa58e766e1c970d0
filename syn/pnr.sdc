current_design $::env(DESIGN_NAME)

# CLOCK
set clk_period 1739
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# INPUTS
# The reset is timed like any other input, so its recovery and removal checks
# run on the buffered reset tree after placement.
set inputs [all_inputs -no_clocks]
# Max 348 ps: the sending flop and wiring outside the block take a fifth of the cycle.
set_input_delay -max [expr {0.20 * $clk_period}] -clock clk_i $inputs
# Min 87 ps: the shortest outside path, flop clock-to-output and a short wire, is a twentieth of the cycle.
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk_i $inputs

# OUTPUTS
# Max 348 ps: wiring and setup at the receiving flop take a fifth of the cycle.
set_output_delay -max [expr {0.20 * $clk_period}] -clock clk_i [all_outputs]
# Min -20 ps: the receiving flop needs 20 ps of hold beyond its own clock edge.
set_output_delay -min -20 -clock clk_i [all_outputs]
