# =============================================================================
# abort.ys : read ak_sched_abort in its harness
# =============================================================================

read_slang -D FORMAL -D SYNTHESIS --top ak_fv_abort build/formal/ak_pkg.sv rtl/sched/ak_sched_pkg.sv rtl/sched/ak_sched_abort.sv formal/ak_fv_abort.sv
prep -top ak_fv_abort
flatten
opt -full
