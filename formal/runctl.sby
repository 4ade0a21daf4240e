# =============================================================================
# runctl.sby : run control at a leave, two contexts
# =============================================================================

[tasks]
leave
order
halting

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil design.il
leave: chformal -assert -remove c:*p_resume_then_step* c:*p_halting_*
order: chformal -assert -remove c:*p_leave_* c:*p_halting_*
halting: chformal -assert -remove c:*p_leave_* c:*p_resume_then_step*

[files]
design.il
