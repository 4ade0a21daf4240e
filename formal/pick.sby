# =============================================================================
# pick.sby : pick order over two contexts and two groups
# =============================================================================

[tasks]
order

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_rtlil design.il

[files]
design.il
