# Slack and clock insertion of a routed block at the slow and fast corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time against the constraints in the tree, not the copy taken at synthesis
read_sdc $::env(SDC_FILE)
set_propagated_clock [get_clocks i_clk]

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "parasitics extracted"
} else {
  estimate_parasitics -global_routing
  puts "parasitics estimated from global routing"
}

# The port delays count from the neighbouring units' flops, which a balanced
# tree clocks at this block's own insertion. Each corner is timed with the
# virtual port clock at the least and at the greatest insertion of the block's
# flops, and the worse slack of the two is reported.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner
  set latency [sta::redirect_string_end]
  if {![regexp {rise -> rise.*?\n\s*([-0-9.]+)\s+([-0-9.]+) latency} $latency -> low high]} {
    error "no clock latency for corner $corner"
  }
  puts "layout insertion $corner $low $high ps"

  set setup {}
  set hold {}
  foreach insertion [list $low $high] {
    set_clock_latency -source $insertion [get_clocks port_clk]
    lappend setup [worst_slack -corner $corner -max]
    lappend hold [worst_slack -corner $corner -min]
    puts "port clock at $insertion ps, $corner"
    report_checks -corner $corner -path_delay max -digits 1
    report_checks -corner $corner -path_delay min -digits 1
  }
  puts "layout setup $corner [format %.1f [tcl::mathfunc::min {*}$setup]] ps"
  puts "layout hold $corner [format %.1f [tcl::mathfunc::min {*}$hold]] ps"
}

report_tns
report_design_area
