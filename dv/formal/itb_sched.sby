# Grant legality: unbounded (abc pdr). Progress beside queues at a tile fence: bounded (abc bmc3, depth 20), grant within 8 cycles (a bound of 7 fails).
[tasks]
legal
progress

[options]
legal: mode prove
progress: mode bmc
progress: depth 20

[engines]
legal: abc pdr
progress: abc bmc3

[script]
legal: read_slang -D FORMAL -G PROGRESS=0 --top itb_sched_props itb_pkg.sv itb_sched.sv itb_sched_props.sv
progress: read_slang -D FORMAL -G PROGRESS=1 -G CHARGE_DELAY=4 -G GRANT_BOUND=8 --top itb_sched_props itb_pkg.sv itb_sched.sv itb_sched_props.sv
prep -top itb_sched_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/units/itb_sched.sv
itb_sched_props.sv
