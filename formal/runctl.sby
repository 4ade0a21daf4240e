# =============================================================================
# runctl.sby : run control at a leave, two contexts
# =============================================================================

[tasks]
leave
order

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil design.il
leave: chformal -assert -remove c:*p_resume_then_step*
order: chformal -assert -remove c:*p_leave_*

[files]
design.il
