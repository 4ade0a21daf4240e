-f rtl/sched/sched.f
formal/ak_fv_runctl.sv
formal/tb_fv_runctl.sv
