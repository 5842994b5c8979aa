rtl/common/itb_pkg.sv
rtl/units/itb_sched.sv
dv/unit/sched/tb_itb_sched.sv
