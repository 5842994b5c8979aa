# Grant legality and the bank caps after an empty ring or a WEIGHT write (abc pdr), and
# progress beside queues at a tile fence (k-induction), all unbounded. A grant
# comes within 8 cycles, and a bound of 7 fails.
[tasks]
legal
cap
progress

[options]
timeout 1800
mode prove
progress: depth 10

[engines]
legal: abc pdr
cap: abc pdr
progress: smtbmc bitwuzla

[script]
legal: read_slang -D FORMAL -G PROGRESS=0 --top itb_sched_props itb_pkg.sv itb_sched.sv itb_sched_props.sv
cap: read_slang -D FORMAL -G PROGRESS=0 -G CAP=1 --top itb_sched_props itb_pkg.sv itb_sched.sv itb_sched_props.sv
progress: read_slang -D FORMAL -G PROGRESS=1 -G CHARGE_DELAY=4 -G GRANT_BOUND=8 --top itb_sched_props itb_pkg.sv itb_sched.sv itb_sched_props.sv
prep -top itb_sched_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/units/itb_sched.sv
itb_sched_props.sv
