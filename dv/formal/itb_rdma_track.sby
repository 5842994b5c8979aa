# Bounded proof (abc bmc3, depth 12) of itb_rdma_track at 4 entries and 2 IDs
[options]
timeout 1800
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 -G IDS=2 --top itb_rdma_track_props itb_pkg.sv itb_fifo.sv itb_ram_1r1w.sv itb_rdma_track.sv itb_rdma_track_props.sv
prep -top itb_rdma_track_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_fifo.sv
../../rtl/common/itb_ram_1r1w.sv
../../rtl/units/itb_rdma_track.sv
itb_rdma_track_props.sv
