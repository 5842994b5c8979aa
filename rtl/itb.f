rtl/common/itb_pkg.sv
rtl/common/itb_fifo.sv
rtl/common/itb_head_fifo.sv
rtl/common/itb_skid.sv
rtl/common/itb_ram_1p.sv
rtl/common/itb_ram_1r1w.sv
rtl/units/itb_comp_alpha.sv
rtl/units/itb_comp_blend.sv
rtl/units/itb_comp_recip.sv
rtl/units/itb_comp.sv
rtl/units/itb_desc.sv
rtl/units/itb_desc_check.sv
rtl/units/itb_desc_decode.sv
rtl/units/itb_desc_fault.sv
rtl/units/itb_desc_fetch.sv
rtl/units/itb_desc_read.sv
rtl/units/itb_desc_ring.sv
rtl/units/itb_desc_tables.sv
rtl/units/itb_pack.sv
rtl/units/itb_pack_beat.sv
rtl/units/itb_pack_burst.sv
rtl/units/itb_pack_csc.sv
rtl/units/itb_pack_fmt.sv
rtl/units/itb_pack_conv.sv
rtl/units/itb_pack_matrix.sv
rtl/units/itb_rdma.sv
rtl/units/itb_rdma_stream.sv
rtl/units/itb_rdma_track.sv
rtl/units/itb_regs.sv
rtl/units/itb_rot.sv
rtl/units/itb_scale_pkg.sv
rtl/units/itb_scale.sv
rtl/units/itb_scale_h.sv
rtl/units/itb_scale_hgen.sv
rtl/units/itb_scale_norm.sv
rtl/units/itb_scale_coef.sv
rtl/units/itb_scale_vpoly.sv
rtl/units/itb_scale_hpoly.sv
rtl/units/itb_scale_v.sv
rtl/units/itb_scale_out.sv
rtl/units/itb_scale_dispatch.sv
rtl/units/itb_scale_fir.sv
rtl/units/itb_scale_round.sv
rtl/units/itb_scale_mul.sv
rtl/units/itb_sched.sv
rtl/units/itb_unpack.sv
rtl/units/itb_unpack_fetch.sv
rtl/units/itb_unpack_decode.sv
rtl/units/itb_unpack_csc.sv
rtl/units/itb_unpack_csc_lane.sv
rtl/units/itb_unpack_table.sv
rtl/units/itb_unpack_chroma.sv
rtl/units/itb_unpack_join.sv
rtl/units/itb_unpack_loop.sv
rtl/units/itb_unpack_rowq.sv
rtl/units/itb_unpack_mask.sv
rtl/units/itb_unpack_window.sv
rtl/units/itb_unpack_rows.sv
rtl/units/itb_unpack_slots.sv
rtl/units/itb_walk.sv
rtl/units/itb_walk_ctx.sv
rtl/units/itb_walk_area.sv
rtl/units/itb_walk_front.sv
rtl/units/itb_walk_fetch.sv
rtl/units/itb_walk_charge.sv
rtl/units/itb_walk_cmds.sv
rtl/units/itb_walk_emit.sv
rtl/units/itb_walk_intake.sv
rtl/units/itb_walk_span.sv
rtl/units/itb_walk_map.sv
rtl/units/itb_walk_plan.sv
rtl/units/itb_walk_rows.sv
rtl/units/itb_walk_wrap.sv
rtl/units/itb_walk_chroma.sv
rtl/units/itb_wdma.sv
rtl/units/itb_wdma_eoj.sv
rtl/units/itb_wdma_track.sv
rtl/itb_top.sv
rtl/units/itb_qos.sv
