rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/common/itb_head_fifo.sv
rtl/common/itb_skid.sv
rtl/common/itb_ram_1r1w.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/units/itb_scale_pkg.sv
rtl/units/itb_scale_hgen.sv
rtl/units/itb_scale_norm.sv
rtl/units/itb_scale_vpoly.sv
rtl/units/itb_scale_hpoly.sv
rtl/units/itb_scale_coef.sv
rtl/units/itb_scale_h.sv
rtl/units/itb_scale_v.sv
rtl/units/itb_scale_out.sv
rtl/units/itb_scale_dispatch.sv
rtl/units/itb_scale_fir.sv
rtl/units/itb_scale_round.sv
rtl/units/itb_scale_mul.sv
rtl/units/itb_scale.sv
dv/unit/scale/tb_itb_scale.sv
