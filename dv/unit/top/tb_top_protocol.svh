// =============================================================================
// tb_top_protocol.svh : protocol model counterexamples as top-level tests
// =============================================================================

  // ===========================================================================
  // Ticket log of one bank
  // ===========================================================================

  // Tickets are labelled in the order they are taken. The tests issue nothing
  // on the logged bank while the kill is high, so a ticket taken then is
  // labelled as the abort's return.
  localparam int LOG_TICKETS = 32;

  int                  log_bank = -1;
  int                  log_group;
  string               log_labels[$];
  string               ticket_label [LOG_TICKETS];
  int unsigned         ticket_taken [LOG_TICKETS];
  int unsigned         ticket_served[LOG_TICKETS];
  int                  tickets_taken = 0;
  int                  tickets_served = 0;
  int unsigned         log_kill_cycle = 0;
  logic [TICKET_W-1:0] log_next;
  logic [TICKET_W-1:0] log_serve;
  owner_t              log_owner;
  owner_t              log_final;

  task automatic log_start(int bank, int group, string labels[$]);
    log_next   = dut.bank_stat[bank].ticket_next;
    log_serve  = dut.bank_stat[bank].ticket_serve;
    log_owner  = dut.bank_stat[bank].owner;
    log_final  = dut.bank_stat[bank].owner_final;
    log_group  = group;
    log_labels = labels;
    log_bank   = bank;
    $display("cycle %0d: bank %0d log starts, owner %s, tickets next %0d serve %0d", cycle, bank, owner_text(log_owner),
             log_next, log_serve);
  endtask

  function automatic string op_name(logic [31:0] insn);
    case (insn[31:25])
      7'd0:    return "claim";
      7'd1:    return "give";
      7'd2:    return "release";
      default: return "ownership operation";
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && log_bank >= 0) begin
      automatic int taken  = int'(TICKET_W'(dut.bank_stat[log_bank].ticket_next - log_next));
      automatic int served = int'(TICKET_W'(dut.bank_stat[log_bank].ticket_serve - log_serve));

      // Kill of the logged group
      if (dut.abort_trace.first_valid && dut.abort_trace.first_groups[log_group]) begin
        log_kill_cycle = cycle;
        $display("cycle %0d: first kill cycle of group %0d, bank %0d owner %s, final %s, tickets next %0d serve %0d",
                 cycle, log_group, log_bank, owner_text(dut.bank_stat[log_bank].owner),
                 owner_text(dut.bank_stat[log_bank].owner_final), dut.bank_stat[log_bank].ticket_next,
                 dut.bank_stat[log_bank].ticket_serve);
      end

      // Tickets taken and served
      repeat (taken) begin
        if (tickets_taken < LOG_TICKETS) begin
          if (dut.kill.valid) ticket_label[tickets_taken] = "abort return";
          else if (log_labels.size() != 0) ticket_label[tickets_taken] = log_labels.pop_front();
          else ticket_label[tickets_taken] = "unexpected";
          ticket_taken[tickets_taken] = cycle;
          $display("cycle %0d: bank %0d ticket %0d taken (%s)", cycle, log_bank, tickets_taken,
                   ticket_label[tickets_taken]);
        end
        tickets_taken++;
      end
      repeat (served) begin
        if (tickets_served < LOG_TICKETS) begin
          ticket_served[tickets_served] = cycle;
          $display("cycle %0d: bank %0d ticket %0d served (%s)", cycle, log_bank, tickets_served,
                   ticket_label[tickets_served]);
        end
        tickets_served++;
      end
      log_next  = dut.bank_stat[log_bank].ticket_next;
      log_serve = dut.bank_stat[log_bank].ticket_serve;

      // Owner and final owner
      if (dut.bank_stat[log_bank].owner !== log_owner || dut.bank_stat[log_bank].owner_final !== log_final) begin
        log_owner = dut.bank_stat[log_bank].owner;
        log_final = dut.bank_stat[log_bank].owner_final;
        $display("cycle %0d: bank %0d owner %s, final %s", cycle, log_bank, owner_text(log_owner),
                 owner_text(log_final));
      end

      // Ownership operations and issues as they retire
      if (dut.retire_trace.valid && dut.retire_trace.insn[6:0] == 7'h0B && dut.retire_trace.insn[14:12] == 3'd1) begin
        $display("cycle %0d: context %0d retires %s", cycle, dut.retire_trace.ctx, op_name(dut.retire_trace.insn));
      end
      if (dut.retire_trace.valid && dut.retire_trace.insn[6:0] == 7'h7B) begin
        $display("cycle %0d: context %0d retires issue to unit %0d", cycle, dut.retire_trace.ctx,
                 dut.retire_trace.insn[14:12]);
      end
    end
  end

  function automatic int ticket_of(string label);
    for (int i = 0; i < tickets_taken && i < LOG_TICKETS; i++) begin
      if (ticket_label[i] == label) return i;
    end
    return -1;
  endfunction

  // The named ticket was taken before the first kill cycle and served before
  // or after it
  function automatic void expect_ticket(string label, bit served_before_kill);
    int i = ticket_of(label);
    if (i < 0) begin
      fail($sformatf("no ticket of %s was taken", label));
      return;
    end
    if (log_kill_cycle == 0) begin
      fail("no kill of the logged group was seen");
      return;
    end
    if (ticket_taken[i] >= log_kill_cycle) begin
      fail($sformatf("%s took its ticket at cycle %0d, not before the first kill cycle %0d", label, ticket_taken[i],
                     log_kill_cycle));
    end
    if (i >= tickets_served) begin
      fail($sformatf("ticket of %s never served", label));
    end else if (served_before_kill && ticket_served[i] >= log_kill_cycle) begin
      fail($sformatf("%s served at cycle %0d, not before the first kill cycle %0d", label, ticket_served[i],
                     log_kill_cycle));
    end else if (!served_before_kill && ticket_served[i] <= log_kill_cycle) begin
      fail($sformatf("%s served at cycle %0d, not after the first kill cycle %0d", label, ticket_served[i],
                     log_kill_cycle));
    end
  endfunction

  function automatic void print_order();
    $display("order on bank %0d, first kill cycle %0d:", log_bank, log_kill_cycle);
    for (int i = 0; i < tickets_taken && i < LOG_TICKETS; i++) begin
      $display("  ticket %0d (%s) taken %0d, served %0s", i, ticket_label[i], ticket_taken[i],
               i < tickets_served ? $sformatf("%0d", ticket_served[i]) : "never");
    end
  endfunction

  // Owner of a bank held from the cycle it reaches a group until the mailbox
  // word is set
  task automatic hold_owner(int bank, int group, int index, string what);
    owner_t expected = '{kind: OWN_GROUP, id: GROUP_W'(group)};
    int     waited = 0;
    while (dut.bank_stat[bank].owner !== expected) begin
      @(posedge clk);
      if (++waited > 5000) begin
        fail($sformatf("%s: bank %0d never reached group %0d", what, bank, group));
        return;
      end
    end
    while (mbox[index] !== 32'h1) begin
      @(posedge clk);
      if (dut.bank_stat[bank].owner !== expected) begin
        fail($sformatf("%s: bank %0d taken from group %0d by %s", what, bank, group,
                       owner_text(dut.bank_stat[bank].owner)));
        return;
      end
    end
  endtask

  // ===========================================================================
  // Test: claim served, abort of g before its ticketed release is served
  // ===========================================================================

  // g claims bank 4, reads it with a long VMUL and releases it behind the
  // VMUL. n claims bank 4 behind that release. g is aborted while the VMUL
  // runs, so g owns the bank, its release is outstanding and the return of
  // the abort is ticketed behind n's claim. The release must be served in
  // ticket order, n must get the bank and keep it, and the return must never
  // take it.
  task automatic test_claim_release();
    localparam int SHARED = 4;

    grp_setup(1, 32'h0, 1, 1);
    grp_setup(2, 32'h0, 1, 1);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    fill_bank(SHARED, 1024);
    fill_bank(5, 1024, 1);
    fill_bank(8, 16);
    fill_bank(9, 16, 1);
    cfg_desc(0, SHARED, 0, 1024);
    cfg_desc(1, 5, 0, 1024);
    cfg_desc(2, 6, 1, 1024);
    cfg_write(6, 14);
    cfg_desc(4, 8, 0, 16);
    cfg_desc(5, 9, 0, 16);
    cfg_desc(6, SHARED, 1, 16);
    log_start(SHARED, 1, '{"claim by g", "VMUL of g", "release by g", "claim by n", "VMUL of n", "release by n"});
    watch_owner = dut.bank_stat[SHARED].owner;
    watch_bank  = SHARED;

    ctx_start(1);
    wait_cycles(100);
    ctx_start(0);
    wait_mbox(2, 1);
    abort_group(1);
    while (!dut.kill.valid) @(posedge clk);
    if (!(dut.u_mem.port_conn[PORT_CMAC0_A] && dut.u_mem.port_bank[PORT_CMAC0_A] == 4'(SHARED))) begin
      fail("the VMUL of g was not running on bank 4 when g was aborted");
    end
    if (dut.bank_stat[SHARED].owner !== owner_t'{kind: OWN_GROUP, id: 5'd1}) begin
      fail($sformatf("bank 4 owned by %s at the kill, not by g", owner_text(dut.bank_stat[SHARED].owner)));
    end

    // n keeps the bank from the claim until it releases it
    fork
      begin : vmul_owner
        while (!(dut.u_mem.port_conn[PORT_CMAC0_D] && dut.u_mem.port_bank[PORT_CMAC0_D] == 4'(SHARED))) @(posedge clk);
        if (dut.bank_stat[SHARED].owner !== owner_t'{kind: OWN_GROUP, id: 5'd2}) begin
          fail($sformatf("VMUL of n connected to bank 4 owned by %s", owner_text(dut.bank_stat[SHARED].owner)));
        end
      end
    join_none
    hold_owner(SHARED, 2, 7, "n");
    disable fork;
    wait_cycles(20);
    expect_owner(SHARED, OWN_GROUP, 2, "bank 4 before n releases it");

    if (!mbox[3][EV_BANK]) fail($sformatf("n woke from its bank wait with events %04h", mbox[3]));
    if (mbox[4][31] !== 1'b1 || mbox[4][6:4] !== 3'd0) fail($sformatf("VMUL of n: status word %08h", mbox[4]));
    if (mbox[5] !== pattern(8, 3) || mbox[6] !== pattern(8, 15)) begin
      fail($sformatf("n read %08h %08h from bank 4, expected %08h %08h", mbox[5], mbox[6], pattern(8, 3),
                     pattern(8, 15)));
    end
    check_bank(SHARED, 16, 8, "output of n");
    post_sw(1);
    wait_mbox(8, 1);
    wait_cycles(20);

    print_order();
    expect_ticket("claim by g", 1);
    expect_ticket("release by g", 0);
    expect_ticket("claim by n", 0);
    if (watch_log.size() != 4 || watch_log[0] != "group 1" || watch_log[1] != "FREE" || watch_log[2] != "group 2" ||
        watch_log[3] != "FREE") begin
      fail("owners of bank 4 are not g, FREE, n, FREE");
    end
    expect_owner(SHARED, OWN_FREE, 0, "bank 4 at the end");
    for (int b = 5; b <= 6; b++) expect_owner(b, OWN_FREE, 0, "bank of g at the end");
    for (int b = 8; b <= 9; b++) expect_owner(b, OWN_GROUP, 2, "bank of n at the end");
    expect_no_fault(1, 2, "n");
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of g");
    if (cpl_count[0] != 0) fail("completion written for the aborted VMUL of g");
  endtask

  // ===========================================================================
  // Test: claim and give ticketed, abort of g before the claim is served
  // ===========================================================================

  // n runs a long VMUL on bank 9 and releases it behind the VMUL. g claims
  // bank 9 and gives it to h, both ticketed behind n's release, and is
  // aborted while the VMUL runs. The claim of the aborted g is served as a
  // release to home, the give then hands the bank to h, and h runs a VMUL on
  // it and loads it without a fault.
  task automatic test_claim_give();
    localparam int SHARED = 9;

    grp_setup(1, 32'h0, 1, 1);
    grp_setup(2, 32'h0, 1, 1);
    grp_setup(3, 32'h0, 1, 1);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    ctx_setup(2, 3);
    fill_bank(SHARED, 1024);
    fill_bank(10, 1024, 1);
    fill_bank(12, 16);
    fill_bank(13, 16, 1);
    cfg_desc(0, SHARED, 0, 1024);
    cfg_desc(1, 10, 0, 1024);
    cfg_desc(2, 11, 1, 1024);
    cfg_write(6, 14);
    cfg_desc(4, 12, 0, 16);
    cfg_desc(5, 13, 0, 16);
    cfg_desc(6, SHARED, 1, 16);
    log_start(SHARED, 1, '{"claim by n", "VMUL of n", "release by n", "claim by g", "give by g to h", "VMUL of h"});
    watch_owner = dut.bank_stat[SHARED].owner;
    watch_bank  = SHARED;

    ctx_start(2);
    ctx_start(0);
    wait_cycles(100);
    ctx_start(1);
    wait_mbox(1, 1);
    abort_group(1);
    while (!dut.kill.valid) @(posedge clk);
    if (!(dut.u_mem.port_conn[PORT_CMAC0_A] && dut.u_mem.port_bank[PORT_CMAC0_A] == 4'(SHARED))) begin
      fail("the VMUL of n was not running on bank 9 when g was aborted");
    end
    if (dut.bank_stat[SHARED].owner !== owner_t'{kind: OWN_GROUP, id: 5'd2}) begin
      fail($sformatf("bank 9 owned by %s at the kill, not by n", owner_text(dut.bank_stat[SHARED].owner)));
    end

    fork
      begin : vmul_owner
        while (!(dut.u_mem.port_conn[PORT_CMAC0_D] && dut.u_mem.port_bank[PORT_CMAC0_D] == 4'(SHARED))) @(posedge clk);
        if (dut.bank_stat[SHARED].owner !== owner_t'{kind: OWN_GROUP, id: 5'd3}) begin
          fail($sformatf("VMUL of h connected to bank 9 owned by %s", owner_text(dut.bank_stat[SHARED].owner)));
        end
      end
    join_none
    hold_owner(SHARED, 3, 7, "h");
    wait_mbox(9, 1);
    wait_cycles(20);
    disable fork;

    print_order();
    expect_ticket("VMUL of n", 0);
    expect_ticket("claim by g", 0);
    expect_ticket("give by g to h", 0);
    if (watch_log.size() != 3 || watch_log[0] != "group 2" || watch_log[1] != "FREE" || watch_log[2] != "group 3") begin
      fail("owners of bank 9 are not n, FREE, h");
    end
    if (mbox[0][31] !== 1'b1 || mbox[0][6:4] !== 3'd0) fail($sformatf("VMUL of n: status word %08h", mbox[0]));
    check_bank(11, 1024, 9, "output of n");
    if (!mbox[3][EV_BANK]) fail($sformatf("h woke from its bank wait with events %04h", mbox[3]));
    if (mbox[4][31] !== 1'b1 || mbox[4][6:4] !== 3'd0) fail($sformatf("VMUL of h: status word %08h", mbox[4]));
    if (mbox[5] !== pattern(12, 3) || mbox[6] !== pattern(12, 15)) begin
      fail($sformatf("h read %08h %08h from bank 9, expected %08h %08h", mbox[5], mbox[6], pattern(12, 3),
                     pattern(12, 15)));
    end
    check_bank(SHARED, 16, 12, "output of h");
    expect_owner(SHARED, OWN_GROUP, 3, "bank 9 at the end");
    for (int b = 10; b <= 11; b++) expect_owner(b, OWN_GROUP, 2, "bank of n at the end");
    for (int b = 12; b <= 13; b++) expect_owner(b, OWN_GROUP, 3, "bank of h at the end");
    expect_no_fault(2, 3, "h");
    expect_no_fault(1, 2, "n");
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of g");
  endtask

  // ===========================================================================
  // Test: ring given behind a job of the packet group, giver aborted
  // ===========================================================================

  // Group 1 holds the ring after a trigger, reads it with a long VMUL and
  // gives it to group 2 behind the VMUL. Group 2 queues a VMUL writing the
  // ring behind the give. Group 1 is aborted while its VMUL runs, so the give
  // is still outstanding. The give must be served and the ring stay with
  // group 2 until it releases it, and only then go back to the channel,
  // whose next trigger hands it to the restarted group 1.
  task automatic test_ring_give();
    localparam int RING = 2;
    int unsigned handed_at;

    grp_setup(1, 32'h0010_0000, 1, 1);
    grp_setup(2, 32'h0010_0000, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_DETECT0));
    ctx_setup(1, 2);
    cfg_write('h3c / 4, 0);
    fill_bank(5, 1024, 1);
    fill_bank(8, 16);
    fill_bank(9, 16, 1);
    cfg_desc(0, RING, 0, 1024);
    cfg_desc(1, 5, 0, 1024);
    cfg_desc(2, 6, 1, 1024);
    cfg_write(6, 14);
    cfg_desc(4, 8, 0, 16);
    cfg_desc(5, 9, 0, 16);
    cfg_desc(6, RING, 1, 16);
    cap_setup(0, 0, RING, 1, 16, 0);
    ctx_start(0);
    ctx_start(1);
    sample_gap = 1;
    stream_on  = 1'b1;
    wait_cycles(300);
    log_start(RING, 1, '{"VMUL of g", "give by g to h", "VMUL of h", "release by h"});
    watch_owner = dut.bank_stat[RING].owner;
    watch_bank  = RING;

    // Samples stop after the trigger, because capture goes on into the ring
    // after the hand-over and would overwrite the output of group 2
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    stream_on = 1'b0;
    wait_mbox(3, 1);
    abort_group(1);
    while (!dut.kill.valid) @(posedge clk);
    if (!(dut.u_mem.port_conn[PORT_CMAC0_A] && dut.u_mem.port_bank[PORT_CMAC0_A] == 4'(RING))) begin
      fail("the VMUL of group 1 was not running on the ring when group 1 was aborted");
    end
    if (dut.bank_stat[RING].owner !== owner_t'{kind: OWN_GROUP, id: 5'd1}) begin
      fail($sformatf("ring owned by %s at the kill, not by group 1", owner_text(dut.bank_stat[RING].owner)));
    end

    fork
      begin : vmul_owner
        while (!(dut.u_mem.port_conn[PORT_CMAC0_D] && dut.u_mem.port_bank[PORT_CMAC0_D] == 4'(RING))) @(posedge clk);
        if (dut.bank_stat[RING].owner !== owner_t'{kind: OWN_GROUP, id: 5'd2}) begin
          fail($sformatf("VMUL of group 2 connected to the ring owned by %s", owner_text(dut.bank_stat[RING].owner)));
        end
      end
    join_none
    hold_owner(RING, 2, 8, "group 2");
    disable fork;
    wait_cycles(200);
    expect_owner(RING, OWN_GROUP, 2, "ring before group 2 releases it");

    if (!mbox[4][EV_BANK]) fail($sformatf("group 2 woke from its bank wait with events %04h", mbox[4]));
    if (mbox[5][31] !== 1'b1 || mbox[5][6:4] !== 3'd0) fail($sformatf("VMUL of group 2: status word %08h", mbox[5]));
    if (mbox[6] !== pattern(8, 3) || mbox[7] !== pattern(8, 15)) begin
      fail($sformatf("group 2 read %08h %08h from the ring, expected %08h %08h", mbox[6], mbox[7], pattern(8, 3),
                     pattern(8, 15)));
    end
    check_bank(RING, 16, 8, "output of group 2");

    // Release by group 2, then a fresh packet
    post_sw(1);
    wait_mbox(9, 1);
    handed_at = 0;
    for (int n = 0; n < 200 && handed_at == 0; n++) begin
      @(posedge clk);
      if (dut.bank_stat[RING].owner == owner_t'{kind: OWN_CHAN, id: 5'd0}) handed_at = cycle;
    end
    if (handed_at == 0) fail($sformatf("ring not back with channel 0 after the release, owned by %s",
                                       owner_text(dut.bank_stat[RING].owner)));
    stream_on = 1'b1;
    wait_cycles(100);
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    wait_mbox(2, 1);
    stream_on = 1'b0;
    wait_cycles(20);

    print_order();
    expect_ticket("VMUL of g", 0);
    expect_ticket("give by g to h", 0);
    expect_ticket("VMUL of h", 0);
    foreach (watch_log[i]) $display("ring owner %0d: %s", i, watch_log[i]);
    if (watch_log.size() < 4 || watch_log[0] != "group 1" || watch_log[1] != "group 2" || watch_log[2] != "channel 0" ||
        watch_log[3] != "group 1") begin
      fail("ring owners after the trigger are not group 1, group 2, channel 0, group 1");
    end
    expect_owner(RING, OWN_GROUP, 1, "ring after the fresh trigger");
    for (int b = 5; b <= 6; b++) expect_owner(b, OWN_FREE, 0, "bank of group 1 at the end");
    for (int b = 8; b <= 9; b++) expect_owner(b, OWN_GROUP, 2, "bank of group 2 at the end");
    expect_no_fault(1, 2, "group 2");
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of the packet group");
    $display("ring back with channel 0 at cycle %0d, then handed to the fresh packet", handed_at);
  endtask

  // ===========================================================================
  // Access monitor of one bank held by an aborted group
  // ===========================================================================

  // From the first kill cycle of the group until its restart, every cycle in
  // which the bank shows the group as owner must see no connection, no port
  // select, no scalar or capture grant, no stream beat and no RAM cycle on it.
  int          held_bank = -1;
  int          held_group;
  bit          held_window = 1'b0;
  int unsigned held_cycles = 0;
  int unsigned held_access = 0;
  logic [NUM_BANK-1:0] ram_active;

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_ram_active
    assign ram_active[b] = |dut.u_mem.g_bank[b].u_bank.ram_ce;
  end

  always @(posedge clk) begin
    if (rst_n && held_bank >= 0) begin
      automatic owner_t group = '{kind: OWN_GROUP, id: GROUP_W'(held_group)};
      automatic string  seen = "";

      if (dut.abort_trace.first_valid && dut.abort_trace.first_groups[held_group]) held_window = 1'b1;

      if (held_window && dut.bank_stat[held_bank].owner == group) begin
        held_cycles++;
        if (dut.u_mem.bank_conn[held_bank]) seen = {seen, " connection"};
        if (dut.u_mem.u_own.conn_n[held_bank]) seen = {seen, " connection made"};
        for (int p = 0; p < NUM_PORT; p++) begin
          if (dut.u_mem.port_conn[p] && dut.u_mem.port_bank[p] == BANK_W'(held_bank)) begin
            seen = {seen, $sformatf(" select of port %0d", p)};
          end
        end
        if (dut.u_mem.cmd[held_bank].load) seen = {seen, " generator load"};
        if (dut.u_mem.scl_grant[held_bank]) seen = {seen, " scalar grant"};
        if (dut.u_mem.u_scalar.o_scl.valid && dut.u_mem.u_scalar.o_scl_bank == BANK_W'(held_bank)) begin
          seen = {seen, " scalar request"};
        end
        if (dut.u_mem.cap_busy[held_bank]) seen = {seen, " capture write"};
        if (dut.u_mem.wbeat_valid[held_bank]) seen = {seen, " stream write beat"};
        if (dut.u_mem.rd_pop[held_bank]) seen = {seen, " stream read beat"};
        if (ram_active[held_bank]) seen = {seen, " RAM cycle"};
        if (seen != "") begin
          held_access++;
          fail($sformatf("bank %0d owned by aborted group %0d with%s", held_bank, held_group, seen));
        end
      end

      if (dut.abort_trace.restart_valid && dut.abort_trace.restart_groups[held_group]) held_window = 1'b0;
    end
  end

  // ===========================================================================
  // Test: claim and release behind another group's job, abort swept
  // ===========================================================================

  // Every round n claims bank 4, reads it with a 64-word VMUL and releases it
  // behind the VMUL, and g claims it behind that and then releases it
  // (+sweep_mode=0), does nothing more (1) or gives it to h (2), so g's
  // operations are ticketed before its claim is served. The abort of g is
  // requested a swept number of cycles after the VMUL connects. Each round is
  // classed by the bank's tickets in the cycle after the first kill cycle,
  // when ak_mem takes the kill. Once the bank has left g after the kill it
  // must not come back, a bank given to h stays with h until h releases it,
  // and the bank ends FREE with no ticket outstanding.
  typedef enum int {
    SWEEP_EARLY,
    SWEEP_CLAIM_WAITING,
    SWEEP_CLAIM_SERVED,
    SWEEP_LAST_SERVED
  } sweep_class_e;

  task automatic bank_state_line(int bank, string what);
    $display("  cycle %0d %s: bank %0d owner %s, final %s, tickets next %0d serve %0d", cycle, what, bank,
             owner_text(dut.bank_stat[bank].owner), owner_text(dut.bank_stat[bank].owner_final),
             dut.bank_stat[bank].ticket_next, dut.bank_stat[bank].ticket_serve);
  endtask

  task automatic test_claim_release_sweep();
    localparam int SHARED = 4;
    localparam int ROUNDS = 56;
    int          mode;
    int          g_tickets;
    string       class_name[4];
    int          class_rounds[4] = '{0, 0, 0, 0};
    int          bad_rounds[$];
    bit          stuck = 1'b0;
    owner_t      g_owner = '{kind: OWN_GROUP, id: 5'd1};
    owner_t      h_owner = '{kind: OWN_GROUP, id: 5'd3};

    if (!$value$plusargs("sweep_mode=%d", mode)) mode = 0;
    g_tickets = mode == 1 ? 1 : 2;
    class_name[SWEEP_EARLY]         = "g's operations not all ticketed";
    class_name[SWEEP_CLAIM_WAITING] = "claim of g waiting";
    case (mode)
      0: begin
        class_name[SWEEP_CLAIM_SERVED] = "claim of g served, release waiting";
        class_name[SWEEP_LAST_SERVED]  = "release of g served";
      end
      1: begin
        class_name[SWEEP_CLAIM_SERVED] = "claim of g served";
        class_name[SWEEP_LAST_SERVED]  = "";
      end
      default: begin
        class_name[SWEEP_CLAIM_SERVED] = "claim of g served, give waiting";
        class_name[SWEEP_LAST_SERVED]  = "give of g served";
      end
    endcase

    grp_setup(1, 32'h0, 1, 1);
    grp_setup(2, 32'h0, 1, 1);
    grp_setup(3, 32'h0, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_SW));
    ctx_setup(1, 2);
    ctx_setup(2, 3);
    fill_bank(SHARED, 64);
    fill_bank(8, 64, 1);
    cfg_desc(0, SHARED, 0, 64);
    cfg_desc(1, 8, 0, 64);
    cfg_desc(2, 9, 1, 64);
    cfg_write(6, 14);
    cfg_write('h28 / 4, 32'(mode));
    held_group = 1;
    held_bank  = SHARED;
    ctx_start(0);
    ctx_start(1);
    ctx_start(2);
    wait_cycles(100);

    for (int round = 0; round < ROUNDS; round++) begin
      logic [TICKET_W-1:0] base;
      int                  taken;
      int                  served;
      int                  waited = 0;
      sweep_class_e        kind;
      bit                  left_g;
      bit                  h_seen = 1'b0;
      bit                  bad = 1'b0;

      base = dut.bank_stat[SHARED].ticket_next;
      cfg_write('h24 / 4, 32'(round + 1));
      post_sw(1);
      while (!(dut.u_mem.port_conn[PORT_CMAC0_A] && dut.u_mem.port_bank[PORT_CMAC0_A] == 4'(SHARED))) begin
        @(posedge clk);
        if (++waited > 2000) break;
      end
      if (waited > 2000) begin
        fail($sformatf("round %0d: the VMUL of n never connected to bank 4", round));
        break;
      end
      wait_cycles(round);
      abort_group(1);
      while (!dut.kill.valid) @(posedge clk);
      $display("round %0d: abort %0d cycles after the VMUL connected", round, round);
      bank_state_line(SHARED, "first kill cycle");
      @(posedge clk);
      bank_state_line(SHARED, "kill taken by ak_mem");

      // Tickets from the round's start: claim, VMUL and release of n, then
      // the claim of g and its release or give
      taken  = int'(TICKET_W'(dut.bank_stat[SHARED].ticket_next - base));
      served = int'(TICKET_W'(dut.bank_stat[SHARED].ticket_serve - base));
      if (taken < 3 + g_tickets) kind = SWEEP_EARLY;
      else if (served <= 3) kind = SWEEP_CLAIM_WAITING;
      else if (served == 4) kind = SWEEP_CLAIM_SERVED;
      else kind = SWEEP_LAST_SERVED;
      class_rounds[kind]++;
      $display("round %0d: %0d of %0d tickets taken, %0d served: %s", round, taken, 3 + g_tickets, served,
               class_name[kind]);
      if (kind == SWEEP_CLAIM_SERVED && dut.bank_stat[SHARED].owner !== g_owner) begin
        fail($sformatf("round %0d: claim of g served but bank 4 owned by %s", round,
                       owner_text(dut.bank_stat[SHARED].owner)));
      end

      // Once the bank has left g it never comes back in this round, and once
      // it has reached h it stays there until h is posted. A g that had not
      // claimed before the kill may claim afresh after its restart.
      left_g = dut.bank_stat[SHARED].owner != g_owner;
      for (int k = 0; dut.kill.valid || mbox[1] !== 32'(round + 1) || k < 100; k++) begin
        @(posedge clk);
        if (k < 6) bank_state_line(SHARED, "after the kill");
        if (dut.bank_stat[SHARED].owner != g_owner) begin
          left_g = 1'b1;
        end else if (left_g && taken >= 3 + g_tickets && !bad) begin
          bank_state_line(SHARED, "bank back with g");
          fail($sformatf("round %0d: bank 4 handed to g after its kill", round));
          bad = 1'b1;
        end
        if (dut.bank_stat[SHARED].owner == h_owner) begin
          h_seen = 1'b1;
        end else if (h_seen && !bad) begin
          bank_state_line(SHARED, "bank left h");
          fail($sformatf("round %0d: bank 4 taken from h", round));
          bad = 1'b1;
        end
      end
      if (mode == 2 && taken >= 5 && !h_seen) begin
        fail($sformatf("round %0d: the give of g never reached h", round));
        bad = 1'b1;
      end
      if (h_seen) begin
        post_sw(2);
        waited = 0;
        while (dut.bank_stat[SHARED].owner == h_owner && waited++ < 200) @(posedge clk);
        wait_cycles(10);
      end
      if (dut.bank_stat[SHARED].owner.kind !== OWN_FREE || dut.bank_stat[SHARED].owner_final.kind !== OWN_FREE ||
          dut.bank_stat[SHARED].ticket_next !== dut.bank_stat[SHARED].ticket_serve) begin
        bank_state_line(SHARED, "end of round");
        fail($sformatf("round %0d: bank 4 not FREE and quiet at the end of the round", round));
        stuck = 1'b1;
      end
      if (mbox[0][31] !== 1'b1 || mbox[0][6:4] !== 3'd0) begin
        fail($sformatf("round %0d: VMUL of n status word %08h", round, mbox[0]));
      end
      expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'(round + 1), $sformatf("round %0d: aborts of g", round));
      if (bad || stuck) bad_rounds.push_back(round);

      // The next round needs the bank FREE
      if (stuck) break;
    end

    for (int k = 0; k < 4; k++) if (class_name[k] != "") $display("%s: %0d rounds", class_name[k], class_rounds[k]);
    foreach (bad_rounds[i]) $display("round %0d failed", bad_rounds[i]);
    $display("bank 4 owned by the aborted g in %0d cycles between its kill and restart, %0d with an access",
             held_cycles, held_access);
    if (stuck) begin
      $display("sweep stopped at round %0d", bad_rounds[$]);
    end else begin
      if (class_rounds[SWEEP_CLAIM_SERVED] == 0) fail($sformatf("no round met: %s", class_name[SWEEP_CLAIM_SERVED]));
      if (class_rounds[SWEEP_CLAIM_WAITING] == 0) fail("no round met the claim of g waiting");
      check_bank(9, 64, SHARED, "output of n");
    end
    expect_no_fault(1, 2, "n");
    expect_no_fault(2, 3, "h");
  endtask

  // ===========================================================================
  // Test: ring returned under a held trigger, packet group aborted, swept
  // ===========================================================================

  // Group 1 holds the ring of channel 0 after a trigger, and a second trigger
  // is held. When posted, group 1 releases the ring, so the channel hands it
  // straight back to group 1, and group 1 is aborted near that hand-over.
  // Each round logs the return, the hand-over request at ak_mem, the owner
  // change to group 1, t0, the acknowledge of ak_mem and of every unit and
  // the restart. The abort must end within 64 cycles of t0, no bank may have
  // group 1 as owner or final owner at its restart, and the held trigger must
  // either be used before the kill or hand the ring to the restarted group.
  localparam int RK_RING   = 2;
  localparam int RK_NONE   = -1;

  bit rk_on = 1'b0;
  int rk_return;
  int rk_hand_req;
  int rk_hand;
  int rk_t0;
  int rk_mem_ack;
  int rk_ack;
  int rk_restart;
  int rk_held_at_restart;

  task automatic rk_clear();
    rk_return          = RK_NONE;
    rk_hand_req        = RK_NONE;
    rk_hand            = RK_NONE;
    rk_t0              = RK_NONE;
    rk_mem_ack         = RK_NONE;
    rk_ack             = RK_NONE;
    rk_restart         = RK_NONE;
    rk_held_at_restart = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n && rk_on) begin
      automatic owner_t chan  = '{kind: OWN_CHAN, id: 5'd0};
      automatic owner_t group = '{kind: OWN_GROUP, id: 5'd1};

      // Ring return and hand-over
      if (rk_return == RK_NONE && dut.bank_stat[RK_RING].owner == chan) rk_return = int'(cycle);
      if (rk_return != RK_NONE && rk_hand_req == RK_NONE && dut.u_mem.i_cap_own[0].valid &&
          dut.u_mem.i_cap_own[0].op == COP_HAND) begin
        rk_hand_req = int'(cycle);
      end
      if (rk_return != RK_NONE && rk_hand == RK_NONE && dut.bank_stat[RK_RING].owner == group) rk_hand = int'(cycle);

      // Kill, acknowledges and restart of group 1
      if (rk_t0 == RK_NONE && dut.abort_trace.first_valid && dut.abort_trace.first_groups[1]) rk_t0 = int'(cycle);
      if (rk_t0 != RK_NONE && dut.kill.valid && dut.kill.groups[1]) begin
        if (rk_mem_ack == RK_NONE && dut.kill_ack[6]) rk_mem_ack = int'(cycle);
        if (rk_ack == RK_NONE && &dut.kill_ack) rk_ack = int'(cycle);
      end
      if (rk_t0 != RK_NONE && rk_restart == RK_NONE && dut.abort_trace.restart_valid &&
          dut.abort_trace.restart_groups[1]) begin
        rk_restart = int'(cycle);
        for (int b = 0; b < NUM_BANK; b++) begin
          if (dut.bank_stat[b].owner == group || dut.bank_stat[b].owner_final == group) begin
            rk_held_at_restart++;
            $display("cycle %0d: restart of group 1 with bank %0d owner %s, final %s", cycle, b,
                     owner_text(dut.bank_stat[b].owner), owner_text(dut.bank_stat[b].owner_final));
          end
        end
      end
    end
  end

  function automatic string rk_at(int at);
    if (at == RK_NONE) return "never";
    if (rk_t0 == RK_NONE) return $sformatf("%0d", at);
    return $sformatf("%0d (t0%s%0d)", at, at >= rk_t0 ? "+" : "", at - rk_t0);
  endfunction

  // Ring with group 1, its detect counted and a second trigger held
  task automatic rk_ready(int round, inout int consumed, output bit ok);
    owner_t      chan  = '{kind: OWN_CHAN, id: 5'd0};
    owner_t      group = '{kind: OWN_GROUP, id: 5'd1};
    logic [31:0] stat;
    int          waited = 0;

    ok = 1'b0;
    if (dut.bank_stat[RK_RING].owner == chan) begin
      consumed = int'(mbox[1]);
      apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    end
    while (mbox[1] === 32'(consumed) && waited++ < 3000) @(posedge clk);
    if (mbox[1] === 32'(consumed)) begin
      fail($sformatf("round %0d: no detect of group 1, ring owned by %s", round,
                     owner_text(dut.bank_stat[RK_RING].owner)));
      return;
    end
    consumed = int'(mbox[1]);
    wait_cycles(20);
    if (dut.bank_stat[RK_RING].owner != group) begin
      fail($sformatf("round %0d: detect with the ring owned by %s", round, owner_text(dut.bank_stat[RK_RING].owner)));
      return;
    end
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    apb_read(cap_reg(0, CAP_STAT), stat);
    if (stat[2:0] !== 3'd4 || !stat[4]) begin
      fail($sformatf("round %0d: trigger not held in TRIGGERED, CAP_STAT %08h", round, stat));
      return;
    end
    ok = 1'b1;
  endtask

  // Round 0 releases without an abort and measures the cycles from the post
  // to the ring return (L) and from the return to the hand-over request.
  // Rounds 1 to 6 abort by the program (MODE 0, d = round - 1 instructions
  // after the release). Every later round places a deadline miss of group 1
  // at post + L + k, k = -6 to 2, which reaches slots after t0 that the
  // program abort cannot, because the abort instruction must follow the
  // release. A later miss is not placed, because the detect of the hand-over
  // arms the deadline again from GRP_DEADLINE. A round is classed by its slot, the return plus the measured
  // lag, which is where the held trigger's hand-over reaches ak_mem unless
  // the kill holds it back.
  localparam int RK_PROGRAM_ROUNDS = 6;
  localparam int RK_MISS_FIRST     = -6;
  localparam int RK_MISS_LAST      = 2;

  task automatic test_ring_kill_sweep();
    owner_t      chan  = '{kind: OWN_CHAN, id: 5'd0};
    owner_t      group = '{kind: OWN_GROUP, id: 5'd1};
    int          rounds = RK_PROGRAM_ROUNDS + 1 + RK_MISS_LAST - RK_MISS_FIRST + 1;
    int          consumed = 0;
    int          aborts = 0;
    int          latency = RK_NONE;
    int          lag = RK_NONE;
    int          offsets[int];
    int          bad_rounds[$];
    bit          hung = 1'b0;

    grp_setup(1, 32'h0010_0000, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_DETECT0));
    cfg_write('h3c / 4, 0);
    cap_setup(0, 0, RK_RING, 1, 16, 0);
    ctx_start(0);
    sample_gap = 3;
    stream_on  = 1'b1;
    wait_cycles(200);

    for (int round = 0; round < rounds; round++) begin
      bit          ok;
      bit          bad = 1'b0;
      bit          calibrate = round == 0;
      bit          program_abort = round >= 1 && round <= RK_PROGRAM_ROUNDS;
      int          delay = round - 1;
      int          k = round - RK_PROGRAM_ROUNDS - 1 + RK_MISS_FIRST;
      int          slot;
      int          waited = 0;
      int          offset;
      int unsigned post_cycle;
      logic [31:0] post_time;
      string       how;
      logic [31:0] stat;

      rk_ready(round, consumed, ok);
      if (!ok) break;

      // Post time, and the deadline for a miss round
      cfg_write('h20 / 4, 32'(program_abort ? delay : 0));
      cfg_write('h28 / 4, program_abort ? 32'h0 : 32'h1);
      post_time = dut.u_sched.now_r + 300;
      if (program_abort) begin
        how = $sformatf("program abort %0d instructions after the release", delay);
      end else if (calibrate) begin
        how = "release alone";
      end else begin
        how = $sformatf("deadline miss at post + L%s%0d", k >= 0 ? "+" : "", k);
        arm_at(1, post_time + 32'(latency + k));
        apb_write(grp_reg(1, GRP_DEADLINE), 32'h0010_0000);
      end
      while (dut.u_sched.now_r != post_time) @(posedge clk);
      rk_clear();
      rk_on = 1'b1;
      post_cycle = cycle;
      post_sw(0);

      // Release alone: the held trigger hands the ring back, no abort
      if (calibrate) begin
        while ((rk_return == RK_NONE || rk_hand == RK_NONE) && waited++ < 2000) @(posedge clk);
        rk_on = 1'b0;
        if (rk_return == RK_NONE || rk_hand == RK_NONE) begin
          fail($sformatf("round %0d: ring return %s, hand-over %s after the release alone", round, rk_at(rk_return),
                         rk_at(rk_hand)));
          break;
        end
        latency = rk_return - int'(post_cycle);
        lag     = rk_hand_req - rk_return;
        $display("round %0d: %s, ring return post+%0d (L), hand-over request post+%0d, owner group 1 post+%0d", round,
                 how, latency, rk_hand_req - int'(post_cycle), rk_hand - int'(post_cycle));
        continue;
      end

      waited = 0;
      while (rk_t0 == RK_NONE && waited++ < 2000) @(posedge clk);
      if (rk_t0 == RK_NONE) begin
        fail($sformatf("round %0d: group 1 never aborted (%s)", round, how));
        break;
      end
      aborts++;

      // A kill still up 1,000 cycles after t0 is a hang
      waited = 0;
      while ((rk_restart == RK_NONE || dut.kill.valid) && waited++ < 1000) @(posedge clk);
      slot = rk_return == RK_NONE ? RK_NONE : rk_return + lag;
      offset = slot == RK_NONE ? RK_NONE : slot - rk_t0;
      $display("round %0d: %s, ring return %s, slot %s, t0 %0d, hand-over request %s, owner group 1 %s, ack ak_mem %s, all %s, restart %s",
               round, how, rk_at(rk_return), rk_at(slot), rk_t0, rk_at(rk_hand_req), rk_at(rk_hand), rk_at(rk_mem_ack),
               rk_at(rk_ack), rk_at(rk_restart));
      if (slot != RK_NONE && offset >= -2 && offset <= 3) begin
        if (offsets.exists(offset)) offsets[offset]++;
        else offsets[offset] = 1;
      end
      if (rk_restart == RK_NONE || dut.kill.valid) begin
        bank_state_line(RK_RING, "abort not complete");
        fail($sformatf("round %0d: abort of group 1 not complete 1,000 cycles after t0 (hand-over request %s)", round,
                       rk_at(rk_hand_req)));
        hung = 1'b1;
        bad_rounds.push_back(round);
        break;
      end
      if (rk_restart - rk_t0 > 64) begin
        fail($sformatf("round %0d: restart %0d cycles after t0", round, rk_restart - rk_t0));
        bad = 1'b1;
      end
      if (rk_held_at_restart != 0) begin
        fail($sformatf("round %0d: %0d banks with group 1 at its restart", round, rk_held_at_restart));
        bad = 1'b1;
      end

      // Settled: the ring is home or with the live group 1, every other bank
      // is FREE
      wait_cycles(60);
      rk_on = 1'b0;
      apb_read(cap_reg(0, CAP_STAT), stat);
      $display("round %0d: settled with CAP_STAT %08h, ring owner %s, hand-over request %s", round, stat,
               owner_text(dut.bank_stat[RK_RING].owner), rk_at(rk_hand_req));

      // A hand-over taken before the kill uses the held trigger and the ring
      // goes home with the abort. Otherwise the trigger stays held and hands
      // the ring to the restarted group.
      if (rk_hand_req != RK_NONE && rk_hand_req <= rk_t0) begin
        if (stat[2:0] !== 3'd2 || stat[4] || dut.bank_stat[RK_RING].owner != chan) begin
          fail($sformatf("round %0d: hand-over before the kill, then CAP_STAT %08h and ring owner %s", round, stat,
                         owner_text(dut.bank_stat[RK_RING].owner)));
          bad = 1'b1;
        end
      end else if (rk_hand_req == RK_NONE || rk_hand_req <= rk_restart || stat[2:0] !== 3'd4 ||
                   dut.bank_stat[RK_RING].owner != group) begin
        fail($sformatf("round %0d: trigger held at the kill, then hand-over request %s, restart %s, CAP_STAT %08h, ring owner %s",
                       round, rk_at(rk_hand_req), rk_at(rk_restart), stat, owner_text(dut.bank_stat[RK_RING].owner)));
        bad = 1'b1;
      end
      if (dut.bank_stat[RK_RING].home != chan ||
          !(dut.bank_stat[RK_RING].owner == chan || dut.bank_stat[RK_RING].owner == group)) begin
        bank_state_line(RK_RING, "end of round");
        fail($sformatf("round %0d: ring home %s, owner %s", round, owner_text(dut.bank_stat[RK_RING].home),
                       owner_text(dut.bank_stat[RK_RING].owner)));
        bad = 1'b1;
      end
      for (int b = 0; b < NUM_BANK; b++) begin
        if (b != RK_RING && (dut.bank_stat[b].owner.kind != OWN_FREE || dut.bank_stat[b].owner_final.kind != OWN_FREE)) begin
          fail($sformatf("round %0d: bank %0d owned by %s", round, b, owner_text(dut.bank_stat[b].owner)));
          bad = 1'b1;
        end
      end
      expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'(aborts), $sformatf("round %0d: aborts of group 1", round));
      if (bad) bad_rounds.push_back(round);
    end

    stream_on = 1'b0;
    for (int k = -2; k <= 3; k++) begin
      $display("slot at t0%s%0d: %0d rounds", k >= 0 ? "+" : "", k, offsets.exists(k) ? offsets[k] : 0);
    end
    foreach (bad_rounds[i]) $display("round %0d failed", bad_rounds[i]);
    if (!offsets.exists(1)) fail("no round put the hand-over slot on t0+1");
    if (hung) begin
      // Stop here, because the kill is still up and the end of the test
      // would wait on it
      $error("FAIL %s: %0d errors", test, errors);
      $finish;
    end
  endtask
