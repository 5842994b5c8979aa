# Slack and clock insertion of a routed block at the slow and fast corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time against the constraints in the tree, not the copy taken at synthesis
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "parasitics extracted"
} else {
  estimate_parasitics -global_routing
  puts "parasitics estimated from global routing"
}

foreach corner $::env(CORNERS) {
  puts "layout setup $corner [format %.1f [worst_slack -corner $corner -max]] ps"
  puts "layout hold $corner [format %.1f [worst_slack -corner $corner -min]] ps"
  report_checks -corner $corner -path_delay max -digits 1
  report_checks -corner $corner -path_delay min -digits 1

  # Insertion from the clock port to the register clock pins, rising edge
  sta::redirect_string_begin
  report_clock_latency -scenes $corner
  set latency [sta::redirect_string_end]
  if {![regexp {rise -> rise.*?\n\s*([-0-9.]+)\s+([-0-9.]+) latency} $latency -> low high]} {
    error "no clock latency for corner $corner"
  }
  puts "layout insertion $corner $low $high ps"
}

# Slack between the block's own flops
#
# A block below a unit meets the unit's port budgets, which assume a flop
# near every port, while its unit times the same paths whole. We report the
# paths that start and end at a flop of the block apart, so that a miss at a
# port can be told from one inside the block.
set flop_starts [all_registers -clock_pins]
set flop_ends [all_registers -data_pins]
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set paths [find_timing_paths -from $flop_starts -to $flop_ends -path_delay $delay \
      -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      error "no path between flops at corner $corner"
    }
    set path [lindex $paths 0]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts "layout $kind between flops $corner [format %.1f [get_property $path slack]] ps\
      from $start to $end"
  }
}

# Hold at the inputs against the earliest neighbour. The flow repairs hold with
# the input delays of the constraints, counted from the block's own reference
# flop. Here the engine's clock reaches every block's clock port at the same
# time, and a driving flop in another block is clocked at the least insertion
# seen in any laid-out block, plus 20 ps of clock to output and wire. The least
# insertions are those of itb_qos (make pnr at 93aec6b), the least of the
# README's layout table.
set least_insertion {WC 133.18 BC 76.69}
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
foreach corner $::env(CORNERS) {
  set_input_delay -clock i_clk -min [expr {[dict get $least_insertion $corner] + 20}] $data_inputs
  sta::redirect_string_begin
  report_checks -corner $corner -path_delay min -from $data_inputs -format end -digits 1
  set report [sta::redirect_string_end]
  if {![regexp {([-0-9.]+) \((MET|VIOLATED)\)} $report -> slack]} {
    error "no input hold path at corner $corner"
  }
  puts $report
  puts "layout input hold $corner $slack ps"
}

report_tns
report_design_area
