# Bounded proof (abc bmc3, depth 9) of itb_wdma at its real size
[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS --top itb_wdma_props itb_pkg.sv itb_fifo.sv itb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv itb_wdma_track.sv itb_wdma_eoj.sv itb_wdma.sv itb_wdma_props.sv
prep -top itb_wdma_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_fifo.sv
../../rtl/common/itb_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/units/itb_wdma_track.sv
../../rtl/units/itb_wdma_eoj.sv
../../rtl/units/itb_wdma.sv
itb_wdma_props.sv
