-f rtl/sched/sched.f
dv/unit/sched/tb_sched.sv
