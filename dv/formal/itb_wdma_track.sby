# Unbounded proof (abc pdr) of itb_wdma_track at 32 entries and 16 queues
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D FORMAL --top itb_wdma_track_props itb_pkg.sv itb_ram_1r1w.sv itb_wdma_track.sv itb_wdma_track_props.sv
prep -top itb_wdma_track_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_ram_1r1w.sv
../../rtl/units/itb_wdma_track.sv
itb_wdma_track_props.sv
