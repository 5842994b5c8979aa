+incdir+dv/tb
dv/tb/tb_itb_pkg.sv
dv/tb/tb_itb_ref_pkg.sv
dv/tb/tb_itb_dump_pkg.sv
dv/tb/tb_ctl_if.sv
dv/tb/tb_itb_env_pkg.sv
dv/tb/tb_itb_tile_bound.sv
dv/tb/tb_itb_tests_pkg.sv
dv/tb/tb_itb_read_stats.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_itb_qos_check.sv
dv/tb/tb_itb_top.sv
dv/tb/itb_regs_dpi.c
dv/tb/tb_sim_dpi.cpp
