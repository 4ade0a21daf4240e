rtl/common/ak_pkg.sv
rtl/common/ak_ram_sp.sv
rtl/sched/ak_sched_pkg.sv
rtl/sched/ak_sched_group.sv
rtl/sched/ak_sched_abort.sv
rtl/sched/ak_sched_cpl.sv
rtl/sched/ak_sched_timer.sv
rtl/sched/ak_sched_pick.sv
rtl/sched/ak_sched_ctx.sv
rtl/sched/ak_sched.sv
