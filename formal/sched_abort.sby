# =============================================================================
# sched_abort.sby : abort release time inside the scheduler, two contexts
# =============================================================================

[tasks]
bound

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil design.il
chformal -assert -remove c:*p_pick_* c:*p_parked*

[files]
design.il
