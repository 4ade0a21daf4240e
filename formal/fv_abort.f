rtl/common/ak_pkg.sv
rtl/sched/ak_sched_pkg.sv
rtl/sched/ak_sched_abort.sv
formal/ak_fv_abort.sv
formal/tb_fv_abort.sv
