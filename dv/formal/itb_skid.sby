# Unbounded proof (abc pdr) of itb_skid
[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top itb_skid_props itb_skid.sv itb_order_check.sv itb_skid_props.sv
prep -top itb_skid_props

[files]
../../rtl/common/itb_skid.sv
itb_order_check.sv
itb_skid_props.sv
