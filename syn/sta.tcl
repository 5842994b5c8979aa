# Static timing of a synthesized block at the slow and fast corners, before placement
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time against the constraints in the tree, not the copy taken at synthesis
read_sdc $::env(SDC_FILE)

# The reset net is buffered only at placement, so before placement it is left out
set_false_path -from [get_ports i_rst_n]

foreach corner $::env(CORNERS) {
  puts "corner $corner"
  report_checks -corner $corner -path_delay max -group_path_count 3 -fields {slew cap fanout} -digits 1
  report_checks -corner $corner -path_delay min -group_path_count 1 -digits 1
  puts "worst setup slack $corner [format %.0f [worst_slack -corner $corner -max]] ps"
  puts "worst hold slack $corner [format %.0f [worst_slack -corner $corner -min]] ps"
}

# Budget use at the ports
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
report_checks -corner WC -path_delay max -from $data_inputs -format end -group_path_count 1
report_checks -corner WC -path_delay max -to [all_outputs] -format end -group_path_count 1
report_checks -corner WC -path_delay max -to [all_outputs] -digits 1
report_checks -corner WC -path_delay max -to [all_outputs] -group_path_count 1000 -endpoint_path_count 1 -format end -slack_max 0

# Worst endpoints, one path each, listed twice in the same order for the start points and the slacks
report_checks -corner WC -path_delay max -group_path_count 40 -endpoint_path_count 1 -format short
report_checks -corner WC -path_delay max -group_path_count 40 -endpoint_path_count 1 -format end
report_checks -corner BC -path_delay min -group_path_count 10 -endpoint_path_count 1 -format end
report_tns
report_design_area

# Placement margin
#
# Placement, clock-tree synthesis and routing move setup slack, and most of all
# in blocks with RAM macros, whose wires are not seen before placement. With
# the port delays counted from the block's own flops, itb_rot (8 macros) lost
# 80 ps between synthesis and routing, and itb_sched (no macros) gained 19 ps
# under earlier constraints. A block is timed a second time with the margin
# added to the setup uncertainty and must keep positive slack against it
# before it goes to layout.
set macro_margin 100
set logic_margin 50
if {![info exists clock_uncertainty]} {
  error "clock_uncertainty is not set by the constraints"
}
set macro_cells [get_cells -hierarchical -filter "ref_name =~ fake*"]
set margin [expr {[llength $macro_cells] > 0 ? $macro_margin : $logic_margin}]
set_clock_uncertainty -setup [expr {$clock_uncertainty + $margin}] [get_clocks i_clk]
report_checks -corner WC -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
puts "macros [llength $macro_cells]"
puts "placement margin $margin ps, worst setup slack WC [format %.0f [worst_slack -corner WC -max]] ps"
