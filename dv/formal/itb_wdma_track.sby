# Bounded proof (smtbmc bitwuzla, depth 7) of itb_wdma_track at its real size of 32 entries and 16 queues
[options]
timeout 1800
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top itb_wdma_track_props itb_pkg.sv itb_ram_1r1w.sv itb_wdma_track.sv itb_wdma_track_props.sv
prep -top itb_wdma_track_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_ram_1r1w.sv
../../rtl/units/itb_wdma_track.sv
itb_wdma_track_props.sv
