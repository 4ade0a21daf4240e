-f rtl/sched/sched.f
formal/ak_fv_sched.sv
formal/tb_fv_sched.sv
