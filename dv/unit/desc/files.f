rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/common/itb_ram_1p.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/units/itb_desc_check.sv
rtl/units/itb_desc_decode.sv
rtl/units/itb_desc_fault.sv
rtl/units/itb_desc_fetch.sv
rtl/units/itb_desc_read.sv
rtl/units/itb_desc_ring.sv
rtl/units/itb_desc_tables.sv
rtl/units/itb_desc.sv
dv/unit/desc/tb_itb_desc.sv
