# =============================================================================
# abort.sby : abort service within 64 cycles, two groups
# =============================================================================

[tasks]
bound
bounded

[options]
bound: mode prove
bounded: mode bmc
bounded: depth 100

[engines]
bound: abc pdr
bounded: smtbmc yices

[script]
read_rtlil abort.il

[files]
../build/formal/abort.il
