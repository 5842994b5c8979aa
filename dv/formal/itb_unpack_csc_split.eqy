# The lane split of itb_unpack_csc against its two halves of 0c0e642 (make equiv-csc)

[gold]
read_slang -D SYNTHESIS --top itb_unpack_csc gold/itb_pkg.sv gold/itb_unpack_csc.sv gold/itb_unpack_csc_lanes.sv
prep -flatten -top itb_unpack_csc
memory_map
opt_expr
tcl itb_unpack_csc_split.tcl
opt_clean

[gate]
read_slang -D SYNTHESIS --top itb_unpack_csc gate/itb_pkg.sv gate/itb_unpack_csc.sv gate/itb_unpack_csc_lane.sv
prep -flatten -top itb_unpack_csc
memory_map
opt_expr
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
