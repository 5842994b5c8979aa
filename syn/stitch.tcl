# Paths between units: every unit's synthesized netlist under the itb_top
# netlist, linked and timed at the slow corner before placement
source $::env(SCRIPTS_DIR)/util.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}

# A unit without a netlist stays a black box, and the run then fails at the end
set missing {}
foreach netlist $::env(STITCH_NETLISTS) {
  if {[file exists $netlist]} {
    read_verilog $netlist
  } else {
    set unit [lindex [file split $netlist] end-2]
    puts "stitch missing $netlist, $unit is a black box"
    read_verilog $::env(STITCH_STUBS)/$unit.v
    lappend missing $netlist
  }
}
link_design -hier itb_top
read_sdc $::env(SDC_FILE)
set_false_path -from [get_ports i_rst_n]

# Worst path from each unit into each other unit and to the engine's outputs
set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[string first / $name] < 0} {
    lappend units $name
  }
}
# The worst paths out of a unit, kept per receiving unit (the first part of the
# endpoint's name, or the engine's port)
foreach driver $units {
  set outputs [get_pins -quiet $driver/o_*]
  if {[llength $outputs] == 0} {
    continue
  }
  set worst [dict create]
  foreach path [find_timing_paths -through $outputs -path_delay max -group_path_count 2000 \
                  -endpoint_path_count 1] {
    set end [get_full_name [get_property $path endpoint]]
    set receiver [lindex [split $end /] 0]
    if {[llength [split $end /]] == 1} {
      set receiver ports
    }
    set slack [get_property $path slack]
    if {![dict exists $worst $receiver] || $slack < [lindex [dict get $worst $receiver] 0]} {
      dict set worst $receiver [list $slack [get_full_name [get_property $path startpoint]] $end]
    }
  }
  dict for {receiver figures} $worst {
    lassign $figures slack start end
    puts "stitch $driver to $receiver slack [format %.1f $slack] ps, $start to $end"
  }
}

# Worst path from the engine's inputs into each unit and straight to its outputs
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set worst [dict create]
foreach path [find_timing_paths -from $data_inputs -path_delay max -group_path_count 2000 \
                -endpoint_path_count 1] {
  set end [get_full_name [get_property $path endpoint]]
  set receiver [lindex [split $end /] 0]
  if {[llength [split $end /]] == 1} {
    set receiver ports
  }
  set slack [get_property $path slack]
  if {![dict exists $worst $receiver] || $slack < [lindex [dict get $worst $receiver] 0]} {
    dict set worst $receiver [list $slack [get_full_name [get_property $path startpoint]] $end]
  }
}
dict for {receiver figures} $worst {
  lassign $figures slack start end
  puts "stitch ports to $receiver slack [format %.1f $slack] ps, $start to $end"
}

# Every failing endpoint, one path each
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 -format end -slack_max 0
report_checks -path_delay max -group_path_count 5 -digits 1
report_tns
puts "stitch worst setup slack WC [format %.1f [worst_slack -max]] ps"

if {[llength $missing] > 0} {
  puts "stitch incomplete, [llength $missing] units without a netlist"
  exit 1
}
