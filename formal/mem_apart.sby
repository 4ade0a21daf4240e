# =============================================================================
# mem_apart.sby : ticket order with ring changes apart from issues
# =============================================================================

[tasks]
tickets
owners

[options]
mode prove

[engines]
abc --keep-going pdr

[script]
read_rtlil design.il
tickets: chformal -assert -remove c:*p_owner_kind* c:*p_home_kind* c:*p_quiet_final* c:*p_conn_* c:*p_scalar_owner* c:*p_capture_home* c:*p_kill_* c:*p_progress*
owners:  chformal -assert -remove c:*p_ticket_* c:*p_shadow_* c:*p_serve_* c:*p_op_effect* c:*p_scalar_owner* c:*p_capture_home* c:*p_kill_* c:*p_progress*

[files]
design.il
