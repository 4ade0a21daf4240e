// =============================================================================
// ak_dfe_chan.sv : one capture channel, ring indexes and hand-over
// =============================================================================

module ak_dfe_chan
  import ak_pkg::*;
  import ak_dfe_pkg::*;
#(
    parameter int unsigned CHAN = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and register actions
    input chan_cfg_t             i_cfg,
    input logic                  i_trig,
    input logic                  i_from_valid,
    input logic                  i_rel_valid,
    input logic      [IDX_W-1:0] i_index,
    input logic      [      2:0] i_stat_clear,

    // Registered port strobes
    input logic [NUM_SPORT-1:0] i_port_valid,

    // Bank owners and abort
    input bank_stat_t [ NUM_BANK-1:0] i_bank_stat,
    input logic                       i_chan_home,
    input kill_t                      i_kill,
    input logic                       i_rearm_valid,
    input logic       [NUM_GROUP-1:0] i_rearm_groups,

    // Capture decision for the registered sample
    output logic               o_accept,
    output logic [WORD_AW-1:0] o_word,

    // Requests and events
    output cap_own_t o_own,
    output logic     o_detect,
    output logic     o_wmark,
    output logic     o_drop,
    output logic     o_restart,

    output chan_stat_t o_stat
);

  localparam logic [FILL_W-1:0] FULL = FILL_W'(RING);

  // ===========================================================================
  // State
  // ===========================================================================

  chan_state_e state_r, state_nxt;
  logic [IDX_W-1:0] wr_r, wr_nxt;
  logic [IDX_W-1:0] base_r, base_nxt;
  logic [IDX_W-1:0] trig_r, trig_nxt;
  logic [FILL_W-1:0] fill_r, fill_nxt;
  logic [FILL_W-1:0] intact_r, intact_nxt;
  logic [DROP_W-1:0] drop_r, drop_nxt;
  logic held_r, held_nxt;
  logic [FILL_W-1:0] age_r, age_nxt;
  logic [AGE_W-1:0] age_pre_r, age_pre_nxt;
  logic abort_wait_r, abort_wait_nxt;
  logic kill_seen_r;
  logic wm_flag_r, wm_flag_nxt;
  logic ovf_r, ovf_nxt;
  logic relerr_r, relerr_nxt;
  logic skew_r, skew_nxt;
  logic [   IDX_W-1:0] held_index_r;
  logic                from_wait_r;
  logic [   IDX_W-1:0] from_index_r;

  logic                rel_s2_r;
  logic [   IDX_W-1:0] rel_amount_r;
  logic [   IDX_W-1:0] rel_base_r;

  logic [NUM_BANK-1:0] ring_mask;
  logic [NUM_BANK-1:0] ring_mask_r;
  logic                ring_home_r;
  logic                ring_group_r;

  cap_own_t own_r, own_nxt;
  logic detect_r, detect_nxt;
  logic wmark_r, wmark_nxt;

  // ===========================================================================
  // Lead port and ring banks
  // ===========================================================================

  logic [NUM_SPORT-1:0] lead_onehot;
  logic                 lead_valid;
  logic                 skew_now;

  always_comb begin
    lead_onehot = i_cfg.ports & (~i_cfg.ports + NUM_SPORT'(1));
    lead_valid  = |(lead_onehot & i_port_valid);
    skew_now    = |(i_cfg.ports & (i_port_valid ^ {NUM_SPORT{lead_valid}}));
  end

  always_comb begin
    ring_mask = '0;
    for (int p = 0; p < NUM_SPORT; p++) begin
      if (i_cfg.ports[p]) begin
        ring_mask[i_cfg.banks[p]] = 1'b1;
      end
    end
  end

  // Owner of every ring bank, sampled a cycle late
  logic [NUM_BANK-1:0] bank_chan;
  logic [NUM_BANK-1:0] bank_group;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      bank_chan[b]  = (i_bank_stat[b].owner.kind == OWN_CHAN) &&
                      (i_bank_stat[b].owner.id == GROUP_W'(CHAN));
      bank_group[b] = (i_bank_stat[b].owner.kind == OWN_GROUP) &&
                      (i_bank_stat[b].owner.id == i_cfg.group);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_home_r  <= 1'b0;
      ring_group_r <= 1'b0;
      ring_mask_r  <= '0;
    end else begin
      ring_home_r  <= &(bank_chan | ~ring_mask);
      ring_group_r <= &(bank_group | ~ring_mask);
      ring_mask_r  <= ring_mask;
    end
  end

  // ===========================================================================
  // Abort of the packet group
  // ===========================================================================

  logic kill_group;
  logic kill_rise;
  logic rearm_group;

  assign kill_group  = i_kill.valid && i_kill.groups[i_cfg.group];
  assign kill_rise   = kill_group && !kill_seen_r;
  assign rearm_group = i_rearm_valid && i_rearm_groups[i_cfg.group];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_seen_r <= 1'b0;
    end else begin
      kill_seen_r <= kill_group;
    end
  end

  // ===========================================================================
  // Release pipeline
  // ===========================================================================

  // The amount is taken against BASE a cycle before it is applied. A trigger,
  // a return to ARMED or a disable in between voids it, because those are the
  // only other updates of BASE.
  logic base_moved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_s2_r     <= 1'b0;
      rel_amount_r <= '0;
      rel_base_r   <= '0;
    end else begin
      rel_s2_r <= i_rel_valid && !base_moved;
      if (i_rel_valid) begin
        rel_amount_r <= i_index - base_r;
        rel_base_r   <= i_index;
      end
    end
  end

  // ===========================================================================
  // Search point
  // ===========================================================================

  // Indexes compare modulo 2^16, so an index up to half the range behind
  // another counts as before it
  logic [IDX_W-1:0] held_to_from;
  logic [IDX_W-1:0] wr_to_from;
  logic             held_drop;
  logic             restart;

  assign held_to_from = held_index_r - i_index;
  assign wr_to_from   = wr_r - from_index_r;

  // ===========================================================================
  // Channel update
  // ===========================================================================

  logic              flow_state;
  logic              ring_ready;
  logic              held_apply;
  logic              direct_apply;
  logic              apply_ring_ok;
  logic              apply_ring;
  logic              apply_armed_ok;
  logic              apply_armed;
  logic              apply;
  logic              to_armed;
  logic              hold_set;
  logic              rel_apply_ok;
  logic              rel_apply;
  logic              rel_reject;
  logic              writing;
  logic [FILL_W-1:0] age_used;
  logic [ AGE_W-1:0] keep_limit;
  logic [FILL_W-1:0] keep;
  logic              keep_full;
  logic [FILL_W-1:0] fill_rest;
  logic              full_rest;
  logic              accept_rest;
  logic              accept_apply;
  logic              full_pre;
  logic [ IDX_W-1:0] base_apply;
  logic [ IDX_W-1:0] trig_apply;
  logic [FILL_W-1:0] fill_rest_nxt;
  logic [FILL_W-1:0] fill_apply_nxt;

  // The abort input arrives late in the cycle, so everything it can change is
  // computed both ways and it only picks at the end. It matters in ARMED and
  // on the ring's return.
  always_comb begin
    flow_state = (state_r == CH_HANDING) || (state_r == CH_TRIGGERED);
    writing = (state_r == CH_ARMED) || flow_state;
    // The ring is back only when nothing is outstanding on it and no return
    // is owed, so the next hand-over is always taken
    ring_ready = (state_r == CH_TRIGGERED) && ring_home_r && i_chan_home && !abort_wait_r;

    // Trigger handling. A held trigger waits for the end of its group's
    // abort also when the ring comes back in the first kill cycle, because
    // ABORT_WAIT is only set from the next cycle.
    apply_ring_ok = i_cfg.enable && held_r && ring_ready;
    apply_ring = apply_ring_ok && !kill_group;
    apply_armed_ok = i_cfg.enable && (state_r == CH_ARMED) && (held_r || i_trig);
    apply_armed = apply_armed_ok && !kill_group;
    apply = apply_ring || apply_armed;
    held_apply = held_r && ((state_r == CH_ARMED) || ring_ready) && !kill_group;
    direct_apply = i_trig && !held_r && (state_r == CH_ARMED) && !kill_group;
    to_armed = i_cfg.enable && ring_ready && !held_r;

    // A search point drops a held trigger from before it, unless it is applied
    // now. The detector restarts at the first sample taken at or past it.
    held_drop = i_from_valid && held_r && !held_apply && held_to_from[IDX_W-1];
    restart = i_cfg.enable && from_wait_r && !i_from_valid && writing && lead_valid &&
              !wr_to_from[IDX_W-1];

    // A trigger in the cycle that applies or drops the held one is held in
    // its place
    hold_set     = i_cfg.enable && i_trig && (!held_r || held_apply || held_drop) &&
                   !direct_apply && (flow_state || (state_r == CH_ARMED));
    base_moved = apply || to_armed || !i_cfg.enable;

    // History kept by a trigger, a held one whenever one is held
    age_used = held_r ? age_r : '0;
    keep_limit = held_r ? age_pre_r : AGE_W'(i_cfg.pre);
    keep = (keep_limit >= AGE_W'(intact_r)) ? intact_r : keep_limit[FILL_W-1:0];
    keep_full = (keep == FULL);
    base_apply = wr_r - IDX_W'(keep);
    trig_apply = wr_r - IDX_W'(age_used);

    // Release against the fill, only in flow where no abort applies a trigger
    rel_apply_ok = rel_s2_r && flow_state && !to_armed && i_cfg.enable &&
                   (rel_amount_r <= IDX_W'(fill_r));
    rel_apply = rel_apply_ok && !apply_ring;
    rel_reject = (rel_s2_r && !rel_apply) || (i_rel_valid && (base_moved || !flow_state));

    // Fill before this cycle's sample when no trigger is applied. A trigger
    // applied on the ring's return gives the same fill and accept as one
    // applied in ARMED, so both take the apply side of the final select.
    fill_rest = fill_r;
    if (to_armed) begin
      fill_rest = intact_r;
    end else if (rel_apply_ok) begin
      fill_rest = fill_r - rel_amount_r[FILL_W-1:0];
    end
    full_rest = (fill_rest == FULL);

    // Sample taken without and with a trigger applied
    accept_rest = i_cfg.enable && lead_valid &&
                  ((state_r == CH_ARMED) || (flow_state && (to_armed || !full_rest)));
    accept_apply = i_cfg.enable && lead_valid && !keep_full;
    fill_rest_nxt = fill_rest + FILL_W'(accept_rest && !full_rest);
    fill_apply_nxt = keep + FILL_W'(accept_apply);

    full_pre = apply ? keep_full : full_rest;
    o_accept = apply ? accept_apply : accept_rest;
    o_drop = i_cfg.enable && writing && lead_valid && !o_accept;
    o_word = wr_r[WORD_AW-1:0];
  end

  // The drop decision comes late through the ring's return, so the saturated
  // count is formed beside it and only selected
  logic [DROP_W-1:0] drop_inc;

  assign drop_inc = (drop_r != '1) ? drop_r + DROP_W'(1'b1) : drop_r;

  always_comb begin
    state_nxt = state_r;
    wr_nxt = o_accept ? wr_r + IDX_W'(1) : wr_r;
    base_nxt = base_r;
    trig_nxt = trig_r;
    fill_nxt = apply ? fill_apply_nxt : fill_rest_nxt;
    intact_nxt = (o_accept && (intact_r != FULL)) ? intact_r + FILL_W'(1) : intact_r;
    drop_nxt = o_drop ? drop_inc : drop_r;
    held_nxt = held_r;
    age_nxt = (o_accept && (age_r != FULL)) ? age_r + FILL_W'(1) : age_r;
    age_pre_nxt = (o_accept && (age_pre_r != AGE_W'(AGE_MAX))) ? age_pre_r + AGE_W'(1) : age_pre_r;
    abort_wait_nxt = abort_wait_r;
    wm_flag_nxt = wm_flag_r;
    ovf_nxt = (ovf_r && !i_stat_clear[0]) || o_drop;
    relerr_nxt = (relerr_r && !i_stat_clear[1]) || rel_reject;
    skew_nxt = (skew_r && !i_stat_clear[2]) || ((state_r != CH_DISABLED) && skew_now);
    own_nxt = '0;
    detect_nxt = 1'b0;
    wmark_nxt = 1'b0;

    // Trigger applied, now or held
    if (apply) begin
      trig_nxt  = trig_apply;
      base_nxt  = base_apply;
      held_nxt  = 1'b0;
      state_nxt = CH_HANDING;
      own_nxt   = '{valid: 1'b1, op: COP_HAND, banks: ring_mask_r, group: i_cfg.group};
    end
    if (held_drop) begin
      held_nxt = 1'b0;
    end
    if (hold_set) begin
      held_nxt    = 1'b1;
      age_nxt     = FILL_W'(o_accept);
      age_pre_nxt = o_accept ? AGE_W'(i_cfg.pre) + AGE_W'(1) : AGE_W'(i_cfg.pre);
    end

    if (rel_apply) begin
      base_nxt = rel_base_r;
    end

    if (to_armed) begin
      state_nxt = CH_ARMED;
    end

    // Hand-over seen, or cut short by the end of an abort
    if (state_r == CH_HANDING) begin
      if (rearm_group && abort_wait_r) begin
        state_nxt = CH_TRIGGERED;
      end else if (ring_group_r && !abort_wait_r) begin
        state_nxt  = CH_TRIGGERED;
        detect_nxt = 1'b1;
      end
    end

    if (state_r == CH_ARMING && ring_home_r) begin
      state_nxt = CH_ARMED;
    end

    // Abort wait
    if (rearm_group) begin
      abort_wait_nxt = 1'b0;
    end else if (kill_rise && (flow_state || apply)) begin
      abort_wait_nxt = 1'b1;
    end

    // Watermark on the registered fill
    if ((i_cfg.wmark != '0) && (fill_r < i_cfg.wmark)) begin
      wm_flag_nxt = 1'b1;
    end else if ((state_r == CH_TRIGGERED) && wm_flag_r && !abort_wait_r &&
                 (i_cfg.wmark != '0) && (i_cfg.wmark <= FULL)) begin
      wm_flag_nxt = 1'b0;
      wmark_nxt   = 1'b1;
    end

    // Enable and disable override everything above. DROP and the sticky
    // flags stay readable while disabled and clear only with the enable.
    if (state_r == CH_DISABLED) begin
      if (i_cfg.enable) begin
        state_nxt  = CH_ARMING;
        own_nxt    = '{valid: 1'b1, op: COP_BIND, banks: ring_mask, group: '0};
        drop_nxt   = '0;
        ovf_nxt    = 1'b0;
        relerr_nxt = 1'b0;
        skew_nxt   = 1'b0;
      end
      wr_nxt         = '0;
      base_nxt       = '0;
      trig_nxt       = '0;
      fill_nxt       = '0;
      intact_nxt     = '0;
      held_nxt       = 1'b0;
      age_nxt        = '0;
      age_pre_nxt    = '0;
      abort_wait_nxt = 1'b0;
      wm_flag_nxt    = 1'b0;
    end else if (!i_cfg.enable) begin
      state_nxt = CH_DISABLED;
      detect_nxt = 1'b0;
      wmark_nxt = 1'b0;
      own_nxt = '{valid: 1'b1, op: COP_UNBIND, banks: ring_mask_r, group: '0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= CH_DISABLED;
      wr_r         <= '0;
      base_r       <= '0;
      trig_r       <= '0;
      fill_r       <= '0;
      intact_r     <= '0;
      drop_r       <= '0;
      held_r       <= 1'b0;
      age_r        <= '0;
      age_pre_r    <= '0;
      abort_wait_r <= 1'b0;
      wm_flag_r    <= 1'b0;
      ovf_r        <= 1'b0;
      relerr_r     <= 1'b0;
      skew_r       <= 1'b0;
      own_r        <= '0;
      detect_r     <= 1'b0;
      wmark_r      <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      wr_r         <= wr_nxt;
      base_r       <= base_nxt;
      trig_r       <= trig_nxt;
      fill_r       <= fill_nxt;
      intact_r     <= intact_nxt;
      drop_r       <= drop_nxt;
      held_r       <= held_nxt;
      age_r        <= age_nxt;
      age_pre_r    <= age_pre_nxt;
      abort_wait_r <= abort_wait_nxt;
      wm_flag_r    <= wm_flag_nxt;
      ovf_r        <= ovf_nxt;
      relerr_r     <= relerr_nxt;
      skew_r       <= skew_nxt;
      own_r        <= own_nxt;
      detect_r     <= detect_nxt;
      wmark_r      <= wmark_nxt;
    end
  end

  // Search point and the index of a held trigger
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_index_r <= '0;
      from_wait_r  <= 1'b0;
      from_index_r <= '0;
    end else begin
      if (hold_set) begin
        held_index_r <= wr_r;
      end
      if (!i_cfg.enable || (state_r == CH_DISABLED)) begin
        from_wait_r <= 1'b0;
      end else if (i_from_valid) begin
        from_wait_r  <= 1'b1;
        from_index_r <= i_index;
      end else if (restart) begin
        from_wait_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_own     = own_r;
  assign o_detect  = detect_r;
  assign o_restart = restart;
  assign o_wmark   = wmark_r;

  always_comb begin
    o_stat            = '0;
    o_stat.state      = state_r;
    o_stat.held       = held_r;
    o_stat.abort_wait = abort_wait_r;
    o_stat.ovf        = ovf_r;
    o_stat.relerr     = relerr_r;
    o_stat.skew       = skew_r;
    o_stat.wr         = wr_r;
    o_stat.base       = base_r;
    o_stat.trig       = trig_r;
    o_stat.fill       = fill_r;
    o_stat.drop       = drop_r;
    o_stat.from_wait  = from_wait_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Checks across a cycle sample i_rst_n in their antecedent. An attempt at
  // the one edge of a one-cycle reset is not disabled when the reset rises
  // right after that edge, and its next cycle holds the reset values.

  // Fill bounds and the flow-mode index identity
  a_fill_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FULL);
  a_intact_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) intact_r <= FULL);
  a_flow_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CH_HANDING || state_r == CH_TRIGGERED) |->
      ((wr_r - base_r) == IDX_W'(fill_r)));
  a_armed_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CH_ARMED) |-> (fill_r == intact_r));
  a_fill_le_intact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != CH_DISABLED) |-> (fill_r <= intact_r));

  // Every lead sample in a writing state is written or dropped, never both
  a_sample_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg.enable && writing && lead_valid) |-> (o_accept ^ o_drop));
  a_no_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !writing |-> !(o_accept || o_drop));
  a_wr_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && state_r != CH_DISABLED && i_cfg.enable) |=>
      (wr_r == $past(
      wr_r
  ) + IDX_W'($past(
      o_accept
  ))));
  a_drop_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && state_r != CH_DISABLED && i_cfg.enable && drop_r != '1) |=>
      (drop_r == $past(
      drop_r
  ) + DROP_W'($past(
      o_drop
  ))));

  // Flow mode never overwrites a sample that is not released
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_accept && !(((state_r == CH_ARMED) && !apply_armed) || to_armed)) |-> !full_pre);
  a_age_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> (age_r <= intact_r));

  // A restart ends the wait for its search point, and a held trigger is
  // dropped only when it is not applied
  a_restart_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rst_n && restart) |=> !from_wait_r);
  a_drop_not_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_drop |-> !apply);
`endif

endmodule
