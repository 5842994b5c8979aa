# Paths between units: every unit's synthesized netlist under the itb_top
# netlist, linked and timed at the slow corner before placement
source $::env(SCRIPTS_DIR)/util.tcl
define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}

foreach netlist $::env(STITCH_NETLISTS) {
  read_verilog $netlist
}
link_design itb_top
read_sdc $::env(SDC_FILE)
set_false_path -from [get_ports i_rst_n]

# Setup between units: through an output pin of one unit into an input pin of another
set units [get_cells *]
foreach unit $units {
  set name [get_full_name $unit]
  set outputs [get_pins -quiet $name/o_*]
  if {[llength $outputs] == 0} {
    continue
  }
  set paths [find_timing_paths -through $outputs -path_delay max -group_path_count 1]
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    puts "stitch from $name slack [format %.1f [get_property $path slack]] ps to $end"
  }
}
report_checks -path_delay max -group_path_count 5 -digits 1
puts "stitch worst setup slack WC [format %.1f [worst_slack -max]] ps"
