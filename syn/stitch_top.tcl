# itb_top with every unit as a black box, for the timing of the paths between units
set files [split [string trim [read [open rtl/itb.f]]] "\n"]
set macros [split [string trim [read [open rtl/itb_macros.f]]] "\n"]
set boxes {}
foreach unit $::env(STITCH_UNITS) {
  lappend boxes --blackboxed-module $unit
}
yosys read_slang -D SYNTHESIS --top itb_top {*}$boxes {*}$files {*}$macros
yosys hierarchy -top itb_top
yosys proc
yosys opt_clean
yosys write_verilog -noattr -noexpr $::env(STITCH_TOP)

# Port-only copies of the units, which stand in for a unit without a netlist
foreach unit $::env(STITCH_UNITS) {
  yosys select =$unit
  yosys write_verilog -noattr -blackboxes -selected $::env(STITCH_STUBS)/$unit.v
  yosys select -clear
}
