# Elaboration check of the whole design
set files [split [string trim [read [open rtl/itb.f]]] "\n"]
set macros [split [string trim [read [open rtl/itb_macros.f]]] "\n"]
yosys read_slang -D SYNTHESIS --top itb_top {*}$files {*}$macros
yosys hierarchy -check -top itb_top
yosys proc
yosys flatten
yosys opt_clean

# Latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Loops, undriven and multiply driven nets
yosys check -assert -noinit
yosys log "ELAB CLEAN"
