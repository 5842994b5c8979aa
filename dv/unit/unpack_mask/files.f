rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/units/itb_unpack_rows.sv
rtl/units/itb_unpack_slots.sv
rtl/units/itb_unpack_fetch.sv
rtl/units/itb_unpack_window.sv
rtl/units/itb_unpack_mask.sv
dv/unit/unpack_mask/tb_itb_unpack_mask.sv
