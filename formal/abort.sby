# =============================================================================
# abort.sby : abort sequencer stage bounds and release time, two groups
# =============================================================================

[tasks]
kill
queue
release

[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil design.il
kill:    chformal -assert -remove c:*p_take_* c:*p_owed* c:*p_queue_* c:*p_release_* c:*p_abort_bound*
queue:   chformal -assert -remove c:*p_kill_* c:*p_restart_* c:*p_rearm_* c:*p_release_* c:*p_abort_bound*
release: chformal -assert -remove c:*p_kill_* c:*p_restart_* c:*p_rearm_* c:*p_take_* c:*p_owed* c:*p_queue_*

[files]
design.il
