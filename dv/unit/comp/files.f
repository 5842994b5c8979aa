rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/common/itb_skid.sv
rtl/units/itb_comp_alpha.sv
rtl/units/itb_comp_blend.sv
rtl/units/itb_comp_recip.sv
rtl/units/itb_comp.sv
dv/unit/comp/tb_itb_comp.sv
