rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/common/itb_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/units/itb_pack_csc.sv
rtl/units/itb_pack_fmt.sv
rtl/units/itb_pack_conv.sv
rtl/units/itb_pack_matrix.sv
rtl/units/itb_pack_beat.sv
rtl/units/itb_pack_burst.sv
rtl/units/itb_pack.sv
dv/unit/pack/tb_itb_pack.sv
