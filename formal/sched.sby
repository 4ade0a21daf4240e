# =============================================================================
# sched.sby : parked contexts, two contexts
# =============================================================================

[tasks]
parked

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil design.il
chformal -assert -remove c:*p_pick_* c:*p_abort_bound*

[files]
design.il
