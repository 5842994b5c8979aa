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

report_tns
report_design_area
