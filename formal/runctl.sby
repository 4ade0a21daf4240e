# =============================================================================
# runctl.sby : run control at a leave, two contexts
# =============================================================================

[tasks]
leave

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil design.il

[files]
design.il
