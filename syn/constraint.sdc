current_design apf_top

# CLOCK
set clk_period 1739
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# RESET
# The reset tree is not buffered until placement, so rst_ni is left out of
# timing here and its recovery and removal checks wait for the layout.
set_false_path -from [get_ports rst_ni]

# INPUT DELAYS
# Max: the sending flop and wiring outside the block take a fifth of the cycle.
# Min: the shortest outside path is taken as a twentieth of the cycle.
set data_inputs [get_ports {train_i* issue_ready_i feedback_i* mesh_load_i* psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set_input_delay -max [expr {0.20 * $clk_period}] -clock clk_i $data_inputs
set_input_delay -min [expr {0.05 * $clk_period}] -clock clk_i $data_inputs

# OUTPUT DELAYS
# Max: wiring and setup at the receiving flop take a fifth of the cycle.
# Min: the receiving flop is taken to need no hold margin.
set_output_delay -max [expr {0.20 * $clk_period}] -clock clk_i [all_outputs]
set_output_delay -min 0 -clock clk_i [all_outputs]
