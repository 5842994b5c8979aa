# Grant legality and the bank caps after an empty ring or a WEIGHT write (abc pdr), and
# progress beside queues at a tile fence or idle with credit (k-induction), all
# unbounded. The progress task shortens the best-effort hold to 2 cycles so the
# induction stays short, and a grant then comes within 12 cycles.
[tasks]
legal
cap
progress

[options]
timeout 1800
mode prove
progress: depth 14

[engines]
legal: abc pdr
cap: abc pdr
# yices takes the 14-step base case in a third of the CPU time of bitwuzla and boolector
progress: smtbmc yices

[script]
legal: read_slang -D FORMAL -G PROGRESS=0 --top itb_sched_props itb_pkg.sv itb_sched.sv itb_sched_props.sv
cap: read_slang -D FORMAL -G PROGRESS=0 -G CAP=1 --top itb_sched_props itb_pkg.sv itb_sched.sv itb_sched_props.sv
progress: read_slang -D FORMAL -G PROGRESS=1 -G CHARGE_DELAY=4 -G GRANT_BOUND=12 -G HOLD_CYCLES=2 --top itb_sched_props itb_pkg.sv itb_sched.sv itb_sched_props.sv
prep -top itb_sched_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/units/itb_sched.sv
itb_sched_props.sv
