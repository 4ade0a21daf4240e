// =============================================================================
// ak_mem_own.sv : bank ownership, tickets and stream connections
// =============================================================================

module ak_mem_own
  import ak_pkg::*;
  import ak_mem_pkg::*;
#(
    parameter int unsigned BANKS = NUM_BANK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issue
    input logic    [NUM_UNIT-1:0] i_job_valid,
    input logic    [NUM_UNIT-1:0] i_job_ready,
    input job_t                   i_job,
    input own_op_t                i_own_op,

    // Connection control, registered at the unit boundary
    input strm_ctl_t [NUM_PORT-1:0] i_ctl,

    // Abort
    input  kill_t i_kill,
    output logic  o_kill_ack,

    // Capture rings and bank control register
    input  cap_own_t [NUM_CHAN-1:0] i_cap_own,
    input  logic                    i_reg_wr,
    input  logic     [  BANK_W-1:0] i_reg_bank,
    input  logic                    i_reg_bind,
    input  logic     [  CHAN_W-1:0] i_reg_chan,
    output logic                    o_reg_ok,

    // Status
    output bank_stat_t [   BANKS-1:0] o_bank_stat,
    output ev_post_t   [   BANKS-1:0] o_ev_post,
    output logic       [NUM_CHAN-1:0] o_chan_home,

    // Bank commands and connections
    output bank_cmd_t [   BANKS-1:0]             o_cmd,
    output logic      [   BANKS-1:0]             o_bank_conn,
    output logic      [   BANKS-1:0][PORT_W-1:0] o_bank_port,
    output logic      [NUM_PORT-1:0]             o_port_conn,
    output logic      [NUM_PORT-1:0][BANK_W-1:0] o_port_bank
);

  // Bank numbers are decoded on the bits that BANKS needs
  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // ===========================================================================
  // State
  // ===========================================================================

  owner_t   [   BANKS-1:0]                  owner_r;
  owner_t   [   BANKS-1:0]                  final_r;
  owner_t   [   BANKS-1:0]                  home_r;
  logic     [   BANKS-1:0][   TICKET_W-1:0] next_r;
  logic     [   BANKS-1:0][   TICKET_W-1:0] serve_r;
  ticket_t  [   BANKS-1:0][MAX_TICKETS-1:0] tk_r;
  logic     [   BANKS-1:0]                  ret_r;
  logic     [   BANKS-1:0][   TICKET_W-1:0] ret_tk_r;
  logic     [   BANKS-1:0]                  ret_moved_r;
  logic     [   BANKS-1:0]                  conn_r;
  logic     [   BANKS-1:0][     PORT_W-1:0] cport_r;
  logic     [   BANKS-1:0][    GROUP_W-1:0] cgroup_r;
  ev_post_t [   BANKS-1:0]                  ev_r;
  logic                                     kill_seen_r;
  logic                                     ack_r;
  logic     [NUM_PORT-1:0]                  port_conn_r;
  logic     [NUM_PORT-1:0][     BANK_W-1:0] port_bank_r;
  logic     [NUM_CHAN-1:0]                  chan_home_r;

  owner_t   [   BANKS-1:0]                  owner_n;
  owner_t   [   BANKS-1:0]                  final_n;
  owner_t   [   BANKS-1:0]                  home_n;
  logic     [   BANKS-1:0][   TICKET_W-1:0] next_n;
  logic     [   BANKS-1:0][   TICKET_W-1:0] serve_n;
  ticket_t  [   BANKS-1:0][MAX_TICKETS-1:0] tk_n;
  logic     [   BANKS-1:0]                  ret_n;
  logic     [   BANKS-1:0][   TICKET_W-1:0] ret_tk_n;
  logic     [   BANKS-1:0]                  ret_moved_n;
  logic     [   BANKS-1:0]                  ret_record;
  logic     [   BANKS-1:0]                  op_served;
  owner_t   [   BANKS-1:0]                  op_owner;
  logic     [   BANKS-1:0]                  conn_n;
  logic     [   BANKS-1:0][     PORT_W-1:0] cport_n;
  logic     [   BANKS-1:0]                  conn_keep;
  logic     [   BANKS-1:0]                  conn_new;
  logic     [   BANKS-1:0][     PORT_W-1:0] cur_port;
  logic     [   BANKS-1:0][    GROUP_W-1:0] cgroup_n;
  ev_post_t [   BANKS-1:0]                  ev_n;
  logic     [   BANKS-1:0]                  reg_ok;
  logic     [   BANKS-1:0]                  cmd_load;
  logic     [   BANKS-1:0]                  cmd_flush;
  logic     [   BANKS-1:0]                  cmd_queued;
  sdesc_t   [   BANKS-1:0]                  cmd_desc;

  // ===========================================================================
  // Decode shared by all banks
  // ===========================================================================

  logic     [   BANKS-1:0][   TICKET_W-1:0] used;

  always_comb begin
    for (int b = 0; b < BANKS; b++) used[b] = next_r[b] - serve_r[b];
  end

  logic                           kill_first;
  logic [NUM_GROUP-1:0]           kill_set;
  logic                           job_take;
  logic                           op_take;
  logic [ NUM_DESC-1:0][PORT_W:0] job_port;

  assign kill_first = i_kill.valid && !kill_seen_r;
  // The group set arrives cleared while the kill is down
  assign kill_set = i_kill.groups;
  assign job_take = |(i_job_valid & i_job_ready) && !kill_set[i_job.group];
  assign op_take = i_own_op.valid && !kill_set[i_own_op.group];

  always_comb begin
    for (int i = 0; i < NUM_DESC; i++) begin
      job_port[i] = port_of(i_job.unit, i, i_job.desc[i].dir);
    end
  end

  // Banks named by a port load, from the registered connection control
  logic [BANKS-1:0] ctl_load_named;

  always_comb begin
    ctl_load_named = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < NUM_PORT; p++) begin
        if (i_ctl[p].load && (i_ctl[p].desc.bank == BANK_W'(b))) ctl_load_named[b] = 1'b1;
      end
    end
  end

  // Banks named by an issue in this cycle, taken or not
  logic [BANKS-1:0] issue_named;

  always_comb begin
    issue_named = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (i_own_op.valid && (i_own_op.bank == BANK_W'(b))) issue_named[b] = 1'b1;
      for (int i = 0; i < NUM_DESC; i++) begin
        if (|(i_job_valid & i_job_ready) && i_job.desc_valid[i] &&
            (i_job.desc[i].bank == BANK_W'(b))) begin
          issue_named[b] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Per-bank next state
  // ===========================================================================

  logic [NUM_PORT-1:0]             ctl_load;
  logic [NUM_PORT-1:0]             ctl_drop;
  logic [NUM_PORT-1:0][BANK_W-1:0] ctl_bank;
  logic [NUM_DESC-1:0][BANK_W-1:0] job_bank;

  always_comb begin
    for (int p = 0; p < NUM_PORT; p++) begin
      ctl_load[p] = i_ctl[p].load;
      ctl_drop[p] = i_ctl[p].drop;
      ctl_bank[p] = i_ctl[p].desc.bank;
    end
    for (int i = 0; i < NUM_DESC; i++) job_bank[i] = i_job.desc[i].bank;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_next
    ak_mem_own_bank #(
        .BANK(b)
    ) u_bank (
        .i_owner         (owner_r[b]),
        .i_final         (final_r[b]),
        .i_home          (home_r[b]),
        .i_next          (next_r[b]),
        .i_serve         (serve_r[b]),
        .i_used          (used[b]),
        .i_tk            (tk_r[b]),
        .i_ret           (ret_r[b]),
        .i_ret_tk        (ret_tk_r[b]),
        .i_ret_moved     (ret_moved_r[b]),
        .i_conn          (conn_r[b]),
        .i_cport         (cport_r[b]),
        .i_cgroup        (cgroup_r[b]),
        .i_ctl_load      (ctl_load),
        .i_ctl_drop      (ctl_drop),
        .i_ctl_bank      (ctl_bank),
        .i_ctl_load_named(ctl_load_named[b]),
        .i_kill_first    (kill_first),
        .i_kill_set      (kill_set),
        .i_job_take      (job_take),
        .i_job_group     (i_job.group),
        .i_job_fast      (i_job.fast),
        .i_job_desc_valid(i_job.desc_valid),
        .i_job_bank      (job_bank),
        .i_job_port      (job_port),
        .i_op_take       (op_take),
        .i_op_kind       (i_own_op.op),
        .i_op_bank       (i_own_op.bank),
        .i_op_group      (i_own_op.group),
        .i_op_target     (i_own_op.target),
        .i_issue_named   (issue_named[b]),
        .i_cap_own       (i_cap_own),
        .i_reg_wr        (i_reg_wr),
        .i_reg_bank      (i_reg_bank),
        .i_reg_bind      (i_reg_bind),
        .i_reg_chan      (i_reg_chan),
        .o_owner         (owner_n[b]),
        .o_final         (final_n[b]),
        .o_home          (home_n[b]),
        .o_next          (next_n[b]),
        .o_serve         (serve_n[b]),
        .o_tk            (tk_n[b]),
        .o_ret           (ret_n[b]),
        .o_ret_tk        (ret_tk_n[b]),
        .o_ret_record    (ret_record[b]),
        .o_op_served     (op_served[b]),
        .o_op_owner      (op_owner[b]),
        .o_conn          (conn_n[b]),
        .o_cport         (cport_n[b]),
        .o_conn_keep     (conn_keep[b]),
        .o_conn_new      (conn_new[b]),
        .o_cur_port      (cur_port[b]),
        .o_ev            (ev_n[b]),
        .o_cmd_load      (cmd_load[b]),
        .o_cmd_flush     (cmd_flush[b]),
        .o_cmd_queued    (cmd_queued[b]),
        .o_reg_ok        (reg_ok[b])
    );
  end

  assign o_reg_ok = |reg_ok;

  // Descriptor and group of a load, chosen apart from the load decode so that
  // the issue and ticket terms reach only the load bit. A port load takes the
  // descriptor of the one port whose load names the bank, as an and-or
  // select, since a second one fails a_ctl_match. A fast start needs a quiet
  // bank, so it never meets a port load on one bank.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      sdesc_t ctl_desc;
      logic   job_hit;
      sdesc_t job_desc;
      ctl_desc = '0;
      for (int p = 0; p < NUM_PORT; p++) begin
        if (i_ctl[p].load && (i_ctl[p].desc.bank == BANK_W'(b))) ctl_desc |= i_ctl[p].desc;
      end
      job_hit  = 1'b0;
      job_desc = i_job.desc[0];
      for (int i = 0; i < NUM_DESC; i++) begin
        if (i_job.desc_valid[i] && (i_job.desc[i].bank == BANK_W'(b))) begin
          job_hit  = 1'b1;
          job_desc = i_job.desc[i];
        end
      end
      cmd_desc[b] = ctl_load_named[b] ? ctl_desc : job_desc;

      // The group is only read while the bank is connected. A fast start
      // connects only a quiet bank, and a port load only a bank with a
      // serving ticket.
      if (conn_r[b]) cgroup_n[b] = cgroup_r[b];
      else if (job_hit && i_job.fast && (next_r[b] == serve_r[b])) cgroup_n[b] = i_job.group;
      else cgroup_n[b] = tk_r[b][serve_r[b][1:0]].group;

      o_cmd[b].load   = cmd_load[b];
      o_cmd[b].queued = cmd_queued[b];
      o_cmd[b].flush  = cmd_flush[b];
      o_cmd[b].desc   = cmd_desc[b];
    end
  end

  // The owner tag of a bank with a return owed has moved on once it changes.
  // While the return is owed and the tag has not moved, the bank is held by
  // a group, and only a served ownership ticket can change that, so the
  // capture, register and issue terms are left out of this compare.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (ret_record[b]) begin
        ret_moved_n[b] = 1'b0;
      end else begin
        ret_moved_n[b] = ret_moved_r[b] || (op_served[b] && (op_owner[b] != owner_r[b]));
      end
    end
  end

  // Fields that other units act on
  logic unused_issue;
  assign unused_issue = ^{i_job.op, i_job.ctx, i_job.epoch, i_job.slot, i_job.armed, i_job.deadline,
                          i_job.param, i_own_op.ctx, i_own_op.epoch};

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [NUM_PORT-1:0]             port_conn_n;
  logic [NUM_PORT-1:0][BANK_W-1:0] port_bank_n;

  // Port selects from the connections without the fast start, which is laid
  // over them straight from the job. A fast start finds its unit idle, so its
  // ports hold no other bank.
  always_comb begin
    port_conn_n = '0;
    port_bank_n = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < NUM_PORT; p++) begin
        if ((conn_keep[b] && (cport_r[b] == PORT_W'(p))) ||
            (conn_new[b] && (cur_port[b] == PORT_W'(p)))) begin
          port_conn_n[p] = 1'b1;
          port_bank_n[p] = BANK_W'(b);
        end
      end
    end
    for (int i = 0; i < NUM_DESC; i++) begin
      if (job_take && i_job.fast && i_job.desc_valid[i] && job_port[i][PORT_W]) begin
        port_conn_n[job_port[i][PORT_W-1:0]] = 1'b1;
        port_bank_n[job_port[i][PORT_W-1:0]] = i_job.desc[i].bank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r     <= '0;
      final_r     <= '0;
      home_r      <= '0;
      next_r      <= '0;
      serve_r     <= '0;
      tk_r        <= '0;
      ret_r       <= '0;
      ret_tk_r    <= '0;
      ret_moved_r <= '0;
      conn_r      <= '0;
      cport_r     <= '0;
      cgroup_r    <= '0;
      ev_r        <= '0;
      kill_seen_r <= 1'b0;
      port_conn_r <= '0;
      port_bank_r <= '0;
    end else begin
      owner_r     <= owner_n;
      final_r     <= final_n;
      home_r      <= home_n;
      next_r      <= next_n;
      serve_r     <= serve_n;
      tk_r        <= tk_n;
      ret_r       <= ret_n;
      ret_tk_r    <= ret_tk_n;
      ret_moved_r <= ret_moved_n;
      conn_r      <= conn_n;
      cport_r     <= cport_n;
      cgroup_r    <= cgroup_n;
      ev_r        <= ev_n;
      kill_seen_r <= i_kill.valid;
      port_conn_r <= port_conn_n;
      port_bank_r <= port_bank_n;
    end
  end

  // ===========================================================================
  // Kill acknowledge and channel status
  // ===========================================================================

  logic                ack_cond;
  logic [NUM_CHAN-1:0] chan_home_n;

  always_comb begin
    ack_cond = i_kill.valid && kill_seen_r;
    for (int b = 0; b < BANKS; b++) begin
      if ((owner_r[b].kind == OWN_GROUP) && kill_set[owner_r[b].id]) ack_cond = 1'b0;
      if (conn_r[b] && kill_set[cgroup_r[b]]) ack_cond = 1'b0;
      for (int t = 0; t < MAX_TICKETS; t++) begin
        if ((TICKET_W'(t) < used[b]) &&
            (tk_r[b][2'(serve_r[b] + TICKET_W'(t))].kind == TK_JOB) &&
            tk_r[b][2'(serve_r[b] + TICKET_W'(t))].started &&
            kill_set[tk_r[b][2'(serve_r[b] + TICKET_W'(t))].group]) begin
          ack_cond = 1'b0;
        end
      end
    end

    for (int c = 0; c < NUM_CHAN; c++) begin
      owner_t chan;
      chan.kind      = OWN_CHAN;
      chan.id        = GROUP_W'(c);
      chan_home_n[c] = 1'b1;
      for (int b = 0; b < BANKS; b++) begin
        if (owner_eq(
                home_r[b], chan
            ) && !(owner_eq(
                owner_r[b], chan
            ) && owner_eq(
                final_r[b], chan
            ) && (next_r[b] == serve_r[b]) && !ret_r[b])) begin
          chan_home_n[c] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r       <= 1'b0;
      chan_home_r <= '0;
    end else begin
      ack_r       <= ack_cond;
      chan_home_r <= chan_home_n;
    end
  end

  assign o_kill_ack  = ack_r && i_kill.valid;
  assign o_chan_home = chan_home_r;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      o_bank_stat[b].owner        = owner_r[b];
      o_bank_stat[b].owner_final  = final_r[b];
      o_bank_stat[b].home         = home_r[b];
      o_bank_stat[b].ticket_next  = next_r[b];
      o_bank_stat[b].ticket_serve = serve_r[b];
      o_bank_stat[b].ticket_full  = (used[b] == TICKET_W'(MAX_TICKETS));
      o_bank_stat[b].quiet        = (next_r[b] == serve_r[b]);
    end
  end

  assign o_ev_post   = ev_r;
  assign o_bank_conn = conn_r;
  assign o_bank_port = cport_r;
  assign o_port_conn = port_conn_r;
  assign o_port_bank = port_bank_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar b = 0; b < BANKS; b++) begin : g_assert
    // Tickets are served one at a time and in order. The previous edge must be
    // out of reset, because $past after a reset of one cycle returns the value
    // from before it.
    a_serve_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && serve_r[b] != $past(
        serve_r[b]
    ) |-> serve_r[b] == $past(
        serve_r[b]
    ) + TICKET_W'(1));
    a_serve_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used[b] <= TICKET_W'(MAX_TICKETS));
    // An issue never finds the bank full
    a_issue_not_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (next_n[b] != next_r[b]) |-> !o_bank_stat[b].ticket_full);
    // The bank is connected only for a started job of its owner
    a_conn_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      conn_r[b] && !kill_set[cgroup_r[b]] |->
        owner_eq(
        owner_r[b], group_owner(cgroup_r[b])
    ));
    a_conn_ticket :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      conn_r[b] |-> (next_r[b] != serve_r[b]) && tk_r[b][serve_r[b][1:0]].started &&
                    (tk_r[b][serve_r[b][1:0]].port == cport_r[b]));
    // A quiet bank has its final owner
    a_quiet_final :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (next_r[b] == serve_r[b]) && !ret_r[b] |-> owner_eq(
        owner_r[b], final_r[b]
    ));
  end

  // The port selects agree with the bank connections
  logic [NUM_PORT-1:0]             port_conn_ref;
  logic [NUM_PORT-1:0][BANK_W-1:0] port_bank_ref;
  logic                            port_sel_err;

  always_comb begin
    port_conn_ref = '0;
    port_bank_ref = '0;
    port_sel_err  = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (conn_n[b]) begin
        port_conn_ref[cport_n[b]] = 1'b1;
        port_bank_ref[cport_n[b]] = BANK_W'(b);
      end
    end
    for (int p = 0; p < NUM_PORT; p++) begin
      if ((port_conn_n[p] != port_conn_ref[p]) ||
          (port_conn_ref[p] && (p != int'(PORT_DMA_TO)) && (port_bank_n[p] != port_bank_ref[p]))) begin
        port_sel_err = 1'b1;
      end
    end
  end

  a_port_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !port_sel_err);

  // Every load and drop names the bank's current ticket or connection
  logic ctl_miss;

  always_comb begin
    ctl_miss = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      logic job_now;
      logic on_port;
      job_now = (next_r[b] != serve_r[b]) && (tk_r[b][serve_r[b][1:0]].kind == TK_JOB);
      for (int p = 0; p < NUM_PORT; p++) begin
        on_port = job_now && (tk_r[b][serve_r[b][1:0]].port == PORT_W'(p));
        if (i_ctl[p].load && (i_ctl[p].desc.bank == BANK_W'(b)) &&
            !(conn_r[b] && (cport_r[b] == PORT_W'(p))) &&
            !(on_port && tk_r[b][serve_r[b][1:0]].has_port && !tk_r[b][serve_r[b][1:0]].started)) begin
          ctl_miss = 1'b1;
        end
        if (i_ctl[p].drop && (i_ctl[p].desc.bank == BANK_W'(b)) &&
            !(on_port && tk_r[b][serve_r[b][1:0]].started)) begin
          ctl_miss = 1'b1;
        end
      end
    end
  end

  // Checks that need a loop over ports or descriptors
  logic [NUM_PORT-1:0] port_used;
  logic                port_multi;
  logic                job_owner_err;
  logic                fast_busy;
  logic                bank_twice;
  logic                ticket_err;

  always_comb begin
    port_used     = '0;
    port_multi    = 1'b0;
    job_owner_err = 1'b0;
    fast_busy     = 1'b0;
    bank_twice    = 1'b0;
    ticket_err    = 1'b0;
    for (int i = 0; i < NUM_DESC; i++) begin
      if (i_job.desc_valid[i] && (i_job.ticket[i] != next_r[i_job.desc[i].bank[BANK_SEL_W-1:0]]))
        ticket_err = 1'b1;
      if (i_job.desc_valid[i] && (next_r[i_job.desc[i].bank[BANK_SEL_W-1:0]] != serve_r[i_job.desc[i].bank[BANK_SEL_W-1:0]]))
        fast_busy = 1'b1;
      for (int k = i + 1; k < NUM_DESC; k++) begin
        if (i_job.desc_valid[i] && i_job.desc_valid[k] && (i_job.desc[i].bank == i_job.desc[k].bank)) begin
          bank_twice = 1'b1;
        end
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (conn_n[b]) begin
        if (port_used[cport_n[b]] && (cport_n[b] != PORT_DMA_TO)) port_multi = 1'b1;
        port_used[cport_n[b]] = 1'b1;
      end
      for (int i = 0; i < NUM_DESC; i++) begin
        if (job_take && i_job.desc_valid[i] && (i_job.desc[i].bank == BANK_W'(b)) && !owner_eq(
                final_r[b], group_owner(i_job.group)
            )) begin
          job_owner_err = 1'b1;
        end
      end
    end
  end

  // A ring is handed to its packet group only while the channel holds each
  // of its banks with nothing outstanding and no return owed
  logic hand_busy;

  always_comb begin
    hand_busy = 1'b0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_cap_own[c].valid && (i_cap_own[c].op == COP_HAND) && i_cap_own[c].banks[b] &&
            owner_eq(
                home_r[b], '{kind: OWN_CHAN, id: GROUP_W'(c)}
            ) && !(owner_eq(
                owner_r[b], '{kind: OWN_CHAN, id: GROUP_W'(c)}
            ) && (next_r[b] == serve_r[b]) && !ret_r[b])) begin
          hand_busy = 1'b1;
        end
      end
    end
  end

  a_hand_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hand_busy);

  // A bank is connected to at most one port, and a port to one bank except
  // the DMA to-bank port
  a_one_bank_per_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !port_multi);
  // Jobs name only banks whose final owner is the issuing group
  a_job_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !job_owner_err);
  // Every load and drop names the bank's current ticket or connection
  a_ctl_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ctl_miss);
  a_job_op_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(job_take && op_take));
  // The controller starts a job at once only on quiet banks
  a_fast_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take && i_job.fast |-> !fast_busy);
  // The job carries the tickets it takes
  a_job_ticket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> !ticket_err);
  // A job names each bank once
  a_bank_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> !bank_twice);
  a_kill_set_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_kill.valid |-> i_kill.groups == '0);
`endif

endmodule
