# Unbounded proof (abc pdr) of itb_fifo at depths 2, 3 and 4
[tasks]
depth2
depth3
depth4

[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -D FORMAL -G DEPTH=2 --top itb_fifo_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_order_check.sv itb_fifo_props.sv
depth3: read_slang -D FORMAL -G DEPTH=3 --top itb_fifo_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_order_check.sv itb_fifo_props.sv
depth4: read_slang -D FORMAL -G DEPTH=4 --top itb_fifo_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_order_check.sv itb_fifo_props.sv
prep -top itb_fifo_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_fifo.sv
../../rtl/common/itb_head_fifo.sv
itb_order_check.sv
itb_fifo_props.sv
