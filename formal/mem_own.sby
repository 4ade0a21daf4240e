# =============================================================================
# mem_own.sby : bank ownership and ticket order, four banks
# =============================================================================

[tasks]
tickets
owners
kill

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil mem_own.il
tickets: chformal -assert -remove c:*p_owner_kind* c:*p_home_kind* c:*p_quiet_final* c:*p_conn_* c:*p_scalar_owner* c:*p_capture_home* c:*p_kill_*
owners:  chformal -assert -remove c:*p_ticket_* c:*p_shadow_* c:*p_serve_* c:*p_op_effect* c:*p_scalar_owner* c:*p_capture_home* c:*p_kill_*
kill:    chformal -assert -remove c:*p_owner_kind* c:*p_home_kind* c:*p_quiet_final* c:*p_conn_* c:*p_ticket_* c:*p_shadow_* c:*p_serve_* c:*p_op_effect* c:*p_scalar_owner* c:*p_capture_home*

[files]
../build/formal/mem_own.il
