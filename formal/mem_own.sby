# =============================================================================
# mem_own.sby : bank ownership, ticket order and progress, four banks
# =============================================================================

# Each task proves the properties of one bank, with the links between the
# harness and the unit, by k-induction. The strengthening invariants of that
# bank are among its properties, so each task stands alone.

[tasks]
bank0
bank1
bank2
bank3

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_rtlil design.il
bank0: chformal -assert -remove c:*g_bank?1?* c:*g_bank?2?* c:*g_bank?3?*
bank1: chformal -assert -remove c:*g_bank?0?* c:*g_bank?2?* c:*g_bank?3?*
bank2: chformal -assert -remove c:*g_bank?0?* c:*g_bank?1?* c:*g_bank?3?*
bank3: chformal -assert -remove c:*g_bank?0?* c:*g_bank?1?* c:*g_bank?2?*

[files]
design.il
