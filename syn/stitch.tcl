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

# Worst path between each pair of units, between the engine's ports and each unit, and
# from port to port. A path counts for the unit or port that launches it and for every unit
# that it enters or port that it reaches. The 2,000 worst endpoints are searched once from the
# outputs of each unit and once into the inputs of each, and the least slack of the two is kept.
set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  if {[string first / $name] < 0 && [llength [get_pins -quiet $name/i_*]] > 0} {
    lappend units $name
  }
}
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

proc owner {name} {
  set parts [split $name /]
  expr {[llength $parts] == 1 ? "ports" : [lindex $parts 0]}
}

set worst [dict create]
proc keep {driver receiver path} {
  global worst
  set slack [get_property $path slack]
  set key [list $driver $receiver]
  if {![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0]} {
    dict set worst $key [list $slack [get_full_name [get_property $path startpoint]] \
                           [get_full_name [get_property $path endpoint]]]
  }
}

foreach unit $units {
  foreach path [find_timing_paths -through [get_pins $unit/o_*] -path_delay max \
                  -group_path_count 2000 -endpoint_path_count 1] {
    set end [owner [get_full_name [get_property $path endpoint]]]
    if {$end ne $unit} {
      keep $unit $end $path
    }
  }
  foreach path [find_timing_paths -through [get_pins $unit/i_*] -path_delay max \
                  -group_path_count 2000 -endpoint_path_count 1] {
    set start [owner [get_full_name [get_property $path startpoint]]]
    if {$start ne $unit} {
      keep $start $unit $path
    }
  }
}
foreach path [find_timing_paths -from $data_inputs -to [all_outputs] -path_delay max \
                -group_path_count 1 -endpoint_path_count 1] {
  keep ports ports $path
}
foreach key [lsort [dict keys $worst]] {
  lassign $key driver receiver
  lassign [dict get $worst $key] slack start end
  puts "stitch $driver to $receiver slack [format %.1f $slack] ps, $start to $end"
}

# Paths of bandwidth regulation: ARREADY and AWREADY through the DMAs' charge pulses into
# the charge sums of itb_qos, its QoS values into the DMAs that drive ARQOS and AWQOS, and
# its cap flags into the scheduler. Each must exist in the stitched engine. The last three
# are named by the receiving port alone, which itb_top drives from itb_qos only, because a
# second -through on the driving port of the same net finds no path.
proc instance_of {module} {
  foreach cell [get_cells *] {
    if {[get_property $cell ref_name] eq $module} {
      return [get_full_name $cell]
    }
  }
  return {}
}
set qos [instance_of itb_qos]
set rdma [instance_of itb_rdma]
set wdma [instance_of itb_wdma]
set sched [instance_of itb_sched]
set qos_paths [list \
  "i_rd_arready to the descriptor charge sums" [list -from [get_ports i_rd_arready] -through [get_pins -quiet $qos/i_desc_charge*]] \
  "i_wr_awready to the record charge sums" [list -from [get_ports i_wr_awready] -through [get_pins -quiet $qos/i_rec_charge*]] \
  "QoS values to itb_rdma" [list -through [get_pins -quiet $rdma/i_qos_value*]] \
  "QoS values to itb_wdma" [list -through [get_pins -quiet $wdma/i_qos_value*]] \
  "cap flags to itb_sched" [list -through [get_pins -quiet $sched/i_capped*]]]
set qos_missing {}
foreach {name options} $qos_paths {
  set paths {}
  if {$qos ne {} && ![catch {find_timing_paths {*}$options -path_delay max -group_path_count 1 \
                                 -endpoint_path_count 1} found]} {
    set paths $found
  }
  if {[llength $paths] == 0} {
    puts "stitch qos $name: no path"
    lappend qos_missing $name
    continue
  }
  set path [lindex $paths 0]
  puts "stitch qos $name slack [format %.1f [get_property $path slack]] ps,\
    [get_full_name [get_property $path startpoint]] to [get_full_name [get_property $path endpoint]]"
  report_checks {*}$options -path_delay max -digits 1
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
if {[llength $qos_missing] > 0} {
  puts "stitch incomplete, [llength $qos_missing] bandwidth regulation paths not found"
  exit 1
}
