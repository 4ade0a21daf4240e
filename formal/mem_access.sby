# =============================================================================
# mem_access.sby : scalar and capture access by the owner only, four banks
# =============================================================================

[tasks]
access

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil design.il
chformal -assert -remove c:*p_owner_kind* c:*p_home_kind* c:*p_quiet_final* c:*p_conn_* c:*p_ticket_* c:*p_shadow_* c:*p_serve_* c:*p_op_effect* c:*p_kill_* c:*p_progress*

[files]
design.il
