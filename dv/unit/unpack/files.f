rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/common/itb_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/units/itb_unpack.sv
rtl/units/itb_unpack_rows.sv
rtl/units/itb_unpack_slots.sv
rtl/units/itb_unpack_fetch.sv
rtl/units/itb_unpack_decode.sv
rtl/units/itb_unpack_csc.sv
rtl/units/itb_unpack_csc_lane.sv
rtl/units/itb_unpack_table.sv
rtl/units/itb_unpack_chroma.sv
rtl/units/itb_unpack_join.sv
rtl/units/itb_unpack_loop.sv
rtl/units/itb_unpack_rowq.sv
rtl/units/itb_unpack_window.sv
dv/unit/unpack/tb_itb_unpack.sv
