# Tangara-ROC timing constraints

current_design $::env(DESIGN_NAME)

# Clock at 480 MHz, in ps
set clk_period 2083
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Port budgets
# Every port meets logic of the same clock outside the block. The neighbour
# is given 30 % of the cycle before an input is valid or after an output is
# taken, and holds its side for at least 5 % of the cycle. The resets are
# synchronous, so they are timed like any other data input.
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock i_clk $data_inputs
set_input_delay -min $io_min -clock i_clk $data_inputs
set_output_delay -max $io_max -clock i_clk [all_outputs]
set_output_delay -min $io_min -clock i_clk [all_outputs]
