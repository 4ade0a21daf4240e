# =============================================================================
# runctl.sby : run control at a leave, two contexts
# =============================================================================

[tasks]
leave
order
halting
reach

[options]
~reach: mode prove
reach: mode cover
reach: depth 12

[engines]
~reach: abc --keep-going pdr
reach: smtbmc yices

[script]
read_rtlil design.il
reach: chformal -assert -remove
leave: chformal -assert -remove c:*p_resume_then_step* c:*p_halting_*
order: chformal -assert -remove c:*p_leave_* c:*p_run_* c:*p_halting_*
halting: chformal -assert -remove c:*p_leave_* c:*p_run_* c:*p_resume_then_step*

[files]
design.il
