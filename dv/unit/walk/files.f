rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/common/itb_ram_1r1w.sv
rtl/common/itb_ram_1p.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/units/itb_walk_intake.sv
rtl/units/itb_walk_ctx.sv
rtl/units/itb_walk_area.sv
rtl/units/itb_walk_front.sv
rtl/units/itb_walk_plan.sv
rtl/units/itb_walk_span.sv
rtl/units/itb_walk_map.sv
rtl/units/itb_walk_wrap.sv
rtl/units/itb_walk_chroma.sv
rtl/units/itb_walk_rows.sv
rtl/units/itb_walk_fetch.sv
rtl/units/itb_walk_charge.sv
rtl/units/itb_walk_cmds.sv
rtl/units/itb_walk_emit.sv
rtl/units/itb_walk.sv
dv/tb/tb_itb_tile_bound.sv
dv/unit/walk/tb_itb_walk.sv
