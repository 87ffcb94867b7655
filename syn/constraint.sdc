# Tangara-ROC timing constraints

current_design $::env(DESIGN_NAME)

# Clock at 480 MHz, in ps
set clk_period 2083
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Reference register
# Every port delay is taken from the clock at one flop of the block, the
# first one found, never a macro. In tgr_top the top-level tree balances
# these reference flops of all units with one another, so a budget measured
# from the reference is the part of the cycle that the neighbour really
# leaves. Timed from the ideal edge instead, every output is charged and
# every input credited the whole insertion delay of the unit's own tree,
# 510 ps to the link RAM macros of tgr_bucket and up to 899 ps to the flops
# of tgr_alloc.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_pin $pin
    break
  }
}

# Port budgets
# The neighbour is given 30 % of the cycle before an input is valid or after
# an output is taken. An input may change as early as the reference clock,
# so the block's own input paths cover the hold of its flops. An output must
# hold until 50 ps after the reference clock, the skew allowed between the
# reference flops of two units, so each part of a connection's hold is
# counted once. The resets are synchronous and are timed as data.
set io_max [expr {0.30 * $clk_period}]
set io_min_in 0
set io_min_out -50
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock i_clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $io_min_in -clock i_clk -reference_pin $reference_pin -add_delay $data_inputs
set_output_delay -max $io_max -clock i_clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $io_min_out -clock i_clk -reference_pin $reference_pin -add_delay [all_outputs]
