# =============================================================================
# sched_pick.sby : picks inside the scheduler, two contexts
# =============================================================================

[tasks]
progress

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil design.il
chformal -assert -remove c:*p_pick_order* c:*p_parked* c:*p_abort_bound*

[files]
design.il
