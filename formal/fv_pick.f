rtl/common/ak_pkg.sv
rtl/sched/ak_sched_pick.sv
formal/ak_fv_pick.sv
formal/tb_fv_pick.sv
