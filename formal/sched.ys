# =============================================================================
# sched.ys : read ak_sched in its harness
# =============================================================================

read_slang -D FORMAL -D SYNTHESIS --top ak_fv_sched -f build/formal/sched.f formal/ak_fv_sched.sv
prep -top ak_fv_sched
flatten
opt -full
