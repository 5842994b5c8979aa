# Elaboration check of the whole design
yosys -import

set files [split [string trim [read [open rtl/itb.f]]] "\n"]
set macros [split [string trim [read [open rtl/itb_macros.f]]] "\n"]
read_slang -D SYNTHESIS --top itb_top {*}$files {*}$macros
hierarchy -check -top itb_top
proc
opt_clean

# Latches
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Loops, undriven and multiply driven nets
check -assert -noinit
log "ELAB CLEAN"
