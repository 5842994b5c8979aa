# Bounded proof (abc bmc3, depth 10) of itb_rot slot ownership, real 32x32 buffer, tiles up to 4x4
[options]
timeout 1800
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -G SIDE_W=2 --top itb_rot_props itb_pkg.sv itb_fifo.sv itb_head_fifo.sv itb_skid.sv itb_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv itb_rot.sv itb_rot_props.sv
prep -top itb_rot_props

[files]
../../rtl/common/itb_pkg.sv
../../rtl/common/itb_fifo.sv
../../rtl/common/itb_head_fifo.sv
../../rtl/common/itb_skid.sv
../../rtl/common/itb_ram_1r1w.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/units/itb_rot.sv
itb_rot_props.sv
