# =============================================================================
# runctl.ys : read ak_sched in its run control harness
# =============================================================================

read_slang -D FORMAL -D SYNTHESIS --top ak_fv_runctl -f build/formal/sched.f formal/ak_fv_runctl.sv
prep -top ak_fv_runctl
flatten
opt -full
