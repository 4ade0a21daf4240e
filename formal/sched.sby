# =============================================================================
# sched.sby : parked contexts and abort time, two contexts
# =============================================================================

[tasks]
parked
abort

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil sched.il
parked: chformal -assert -remove c:*p_pick_* c:*p_abort_bound*
abort:  chformal -assert -remove c:*p_pick_* c:*p_parked*

[files]
../build/formal/sched.il
