# Byte bucket of one watched queue against its model, its ceiling and floor, and the
# over-budget bit, at the real 16 queues, unbounded (k-induction, 3 steps)
[options]
timeout 1800
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top itb_qos_props itb_pkg.sv itb_qos.sv itb_qos_props.sv
prep -top itb_qos_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/units/itb_qos.sv
itb_qos_props.sv
