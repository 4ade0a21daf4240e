# =============================================================================
# pick.ys : read ak_sched_pick in its harness
# =============================================================================

read_slang -D FORMAL -D SYNTHESIS --top ak_fv_pick build/formal/ak_pkg.sv rtl/sched/ak_sched_pick.sv formal/ak_fv_pick.sv
prep -top ak_fv_pick
flatten
opt -full
