# One clock for the engine and both AXI ports, 600 MHz (ASAP7 times in ps)
set clock_period 1667
set input_max [expr {0.30 * $clock_period}]
# The units that drive these inputs sit on the same clock tree, so their data
# cannot launch before the tree's insertion delay (about 250 ps for a block of
# this size on ASAP7) plus clock to output. We count that in the minimum input
# delay, because an ideal 20 ps would ask the hold repair to delay every input
# by the whole tree.
set clock_insertion 250
set input_min [expr {$clock_insertion + 20}]
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock i_clk -max $input_max $data_inputs
set_input_delay -clock i_clk -min $input_min $data_inputs
set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]
