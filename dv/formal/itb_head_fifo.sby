# Unbounded proof (abc pdr) of itb_head_fifo at depths 2, 4 and 8
[tasks]
depth2
depth4
depth8

[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -D FORMAL -G DEPTH=2 -G HEAD=1 --top itb_fifo_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_order_check.sv itb_fifo_props.sv
depth4: read_slang -D FORMAL -G DEPTH=4 -G HEAD=1 --top itb_fifo_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_order_check.sv itb_fifo_props.sv
depth8: read_slang -D FORMAL -G DEPTH=8 -G HEAD=1 --top itb_fifo_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_order_check.sv itb_fifo_props.sv
prep -top itb_fifo_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_fifo.sv
../../rtl/common/itb_head_fifo.sv
itb_order_check.sv
itb_fifo_props.sv
