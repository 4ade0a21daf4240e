# =============================================================================
# sched.sby : parked contexts and abort time, two contexts
# =============================================================================

[tasks]
pick
parked
abort

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil sched.il
pick:   chformal -assert -remove c:*p_pick_order* c:*p_parked* c:*p_abort_bound*
parked: chformal -assert -remove c:*p_pick_* c:*p_abort_bound*
abort:  chformal -assert -remove c:*p_pick_* c:*p_parked*

[files]
../build/formal/sched.il
