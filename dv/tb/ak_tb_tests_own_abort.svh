// =============================================================================
// ak_tb_tests_own_abort.svh : abort sweep across ownership operations
// =============================================================================

// ===========================================================================
// Abort across a claim, give or release
// ===========================================================================

// Context 0 of group 6 runs own_abort.S, which executes one claim, give or
// release of bank 4 right after the wait that a POST ends (+operation=claim,
// give_out, give_in, release). For give and release the program claims the
// bank first. give_out gives the bank to group 3 and give_in to group 7,
// each bound to context 1, which only waits. The abort of group 6 is a
// GRP_CMD ABORT placed so that its first cycle t0 falls from four cycles
// before the operation's EX cycle to four after it, one round per offset,
// each from reset.
//
// For give_in the sequence must take groups 6 and 7 together. An abort of
// an idle group ends before a second GRP_CMD write could join it, so group 7
// is armed with a short GRP_DEADLINE right before the GRP_CMD ABORT of
// group 6, and its miss is requested in the cycle in which the ABORT is
// taken. Probe rounds find the deadline that lands there, and every later
// round moves it with the ABORT's place.
//
// With +queued the program first issues an ALU cluster copy of bank 4 into
// bank 5 after the post, so that the operation still waits for its ticket
// at t0 and is served only in the sequence. A give toward group 7 must then
// be served as a release to home and post no BANK event. For a claim the
// copy is run by group 3 on context 1, which holds the bank, is picked first
// after the post and releases the bank behind its copy, so that the claim
// waits behind both.
class ak_test_own_abort_sweep extends ak_tb_test;

  localparam int        OWNER_CTX     = 0;
  localparam int        RECEIVER_CTX  = 1;
  localparam int        GROUP         = 6;
  localparam int        OUTSIDE_GROUP = 3;
  localparam int        INSIDE_GROUP  = 7;
  localparam int        OTHER_GROUP   = 9;
  localparam int        BANK          = 4;
  localparam int        FIRST_OFFSET  = -4;
  localparam int        LAST_OFFSET   = 4;
  localparam int        ABORT_BOUND   = 64;
  localparam int        OP_TO_REC     = 3;
  localparam int        START_BOUND   = 400;
  localparam bit [6:0]  OPC_TASK      = 7'h0B;
  localparam bit [31:0] EV_BANK       = 32'h40;
  localparam bit [31:0] EV_SW         = 32'h80;

  localparam bit [ADDR_W-1:0] MBOX_OPERATION = 20'h1_1F40;
  localparam bit [ADDR_W-1:0] MBOX_BANK      = 20'h1_1F44;
  localparam bit [ADDR_W-1:0] MBOX_RECEIVER  = 20'h1_1F48;
  localparam bit [ADDR_W-1:0] MBOX_QUEUED    = 20'h1_1F4C;
  localparam bit [ADDR_W-1:0] MBOX_AHEAD     = 20'h1_1F50;
  localparam int              COPY_BOUND     = 4000;

  string  operation = "give_out";
  int     funct7;
  int     receiver;
  bit     two_groups;
  bit     queued;
  int     miss_lead = -1;

  // Trace events of the current round, in cycles from the end of its reset
  longint now;
  longint op_record;
  longint first_cycle;
  bit [31:0] first_set;
  longint restart_cycle;
  longint other_restart;

  int     rounds_run;
  int     rounds_failed;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  static function ak_tb_test make(ak_tb_env env);
    ak_test_own_abort_sweep test = new(env);
    return test;
  endfunction

  // ===========================================================================
  // Trace monitor
  // ===========================================================================

  task monitor();
    retire_t      rec;
    abort_trace_t abt;
    forever begin
      @(env.trc_vif.cb);
      if (!env.trc_vif.cb.rst_n) begin
        now = 0;
        continue;
      end
      now++;
      rec = env.trc_vif.cb.rec;
      abt = env.trc_vif.cb.abt;
      if (rec.valid === 1'b1 && rec.ctx == 3'(OWNER_CTX) && rec.insn[6:0] == OPC_TASK &&
          rec.insn[14:12] == 3'd1 && rec.insn[31:25] == 7'(funct7) && op_record < 0) begin
        op_record = now;
      end
      if (abt.first_valid === 1'b1 && abt.first_groups[GROUP] === 1'b1 && first_cycle < 0) begin
        first_cycle = now;
        first_set   = 32'(abt.first_groups);
      end
      if (abt.restart_valid === 1'b1) begin
        if (abt.restart_groups[GROUP] === 1'b1 && restart_cycle < 0) restart_cycle = now;
        if (abt.restart_groups[OTHER_GROUP] === 1'b1 && other_restart < 0) other_restart = now;
      end
    end
  endtask

  function string what_of();
    return $sformatf("own_abort: %s%s", operation, queued ? " queued" : "");
  endfunction

  task wait_until(longint cycle);
    while (now < cycle) @(env.trc_vif.cb);
  endtask

  // ===========================================================================
  // One round
  // ===========================================================================

  task start_round();
    bit        ok;
    bit [31:0] data;
    env.reset(4);
    op_record     = -1;
    first_cycle   = -1;
    first_set     = 0;
    restart_cycle = -1;
    other_restart = -1;
    rounds_run++;

    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "own_abort.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "own_abort.dtcm.hex"), ok);
    env.apb.poke(MBOX_STATE, ST_BOOT);
    env.apb.poke(MBOX_OPERATION, operation == "claim" ? 32'd0 : operation == "release" ? 32'd2 : 32'd1);
    env.apb.poke(MBOX_BANK, 32'(BANK));
    env.apb.poke(MBOX_RECEIVER, 32'(receiver));
    env.apb.poke(MBOX_QUEUED, 32'(queued && operation != "claim"));
    env.apb.poke(MBOX_AHEAD, 32'(queued && operation == "claim"));
    env.apb.poke(ak_tb_regs::grp_reg(OUTSIDE_GROUP, ak_tb_regs::GRP_SCHED), 32'h10);
    for (int ctx = OWNER_CTX; ctx <= RECEIVER_CTX; ctx++) begin
      env.apb.poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_WAKE), EV_SW);
    end
    env.apb.boot_ctx(RECEIVER_CTX, 32'(ITCM_BASE), FW_STACK - 32'h100, receiver);
    env.apb.boot_ctx(OWNER_CTX, 32'(ITCM_BASE), FW_STACK, GROUP);

    // Program READY and its setup claim served
    for (int n = 0; n < 100; n++) begin
      env.apb.peek(MBOX_STATE, data);
      if (data == ST_READY) break;
      env.wait_cycles(16);
    end
    ak_tb_log::check(data == ST_READY, $sformatf("own_abort: %s, program state %0d, not READY", operation,
                                                 data));
    env.wait_cycles(32);
  endtask

  // place is the APB gap between the POST that wakes context 0 and the first
  // GRP_CMD ABORT
  task round(int place, output longint t0, input bit probe = 0);
    bit [31:0]   data;
    bit [31:0]   events;
    bit          ok = 1;
    bit          applied;
    apb_status_e status;
    longint      other_write;
    string       what;
    int          owner;

    start_round();
    if (two_groups) begin
      env.apb.poke(ak_tb_regs::grp_reg(INSIDE_GROUP, ak_tb_regs::GRP_DEADLINE), 32'(place + miss_lead));
    end
    env.apb.write(ak_tb_regs::POST, queued && operation == "claim" ? 32'h3 : 32'h1 << OWNER_CTX, status,
                  4'hf, 0);
    if (two_groups) begin
      env.apb.write(ak_tb_regs::grp_reg(INSIDE_GROUP, ak_tb_regs::GRP_CMD), 32'h1, status, 4'hf, 0);
    end
    env.apb.write(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_CMD), 32'h4, status, 4'hf, place);
    ak_tb_log::check(status == APB_OKAY, $sformatf("own_abort: GRP_CMD write ended %s", status.name()));

    for (int n = 0; n < START_BOUND && first_cycle < 0; n++) @(env.trc_vif.cb);
    t0   = first_cycle;
    what = $sformatf("own_abort: %s%s place %0d", operation, queued ? " queued" : "", place);
    if (first_cycle < 0) begin
      ak_tb_log::error($sformatf("%s: no abort of group %0d started", what, GROUP));
      rounds_failed++;
      return;
    end
    if (probe) begin
      wait_until(t0 + ABORT_BOUND);
      return;
    end
    if (two_groups) begin
      ok &= first_set == (32'h1 << GROUP | 32'h1 << INSIDE_GROUP);
      ak_tb_log::check(first_set == (32'h1 << GROUP | 32'h1 << INSIDE_GROUP), $sformatf(
                       "%s: sequence of group %0d holds groups 0x%08h, expected groups %0d and %0d", what,
                       GROUP, first_set, GROUP, INSIDE_GROUP));
    end

    // Release of the group within the bound
    wait_until(t0 + ABORT_BOUND);
    applied = op_record >= 0;
    ak_tb_log::info($sformatf("%s: t0 %0d, operation record %0d, restart %0d", what, t0, op_record,
                              restart_cycle));
    ak_tb_log::check(restart_cycle >= 0 && restart_cycle - t0 <= ABORT_BOUND, $sformatf(
                     "%s: group %0d not restarted %0d cycles after t0 %0d (restart %0d)", what, GROUP,
                     ABORT_BOUND, t0, restart_cycle));
    ok &= restart_cycle >= 0 && restart_cycle - t0 <= ABORT_BOUND;
    for (int group = 0; group < 32; group++) begin
      bit [2:0] cause = group == GROUP ? 3'(AC_SW) : 3'(AC_MISS);
      if (group != GROUP && !(two_groups && group == INSIDE_GROUP)) continue;
      env.apb.peek(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_STATUS), data);
      ok &= data[1:0] == 2'b00 && data[11:8] == 4'd1 && data[18:16] == cause;
      ak_tb_log::check(data[1:0] == 2'b00 && data[11:8] == 4'd1 && data[18:16] == cause, $sformatf(
                       "%s: group %0d GRP_STATUS 0x%08h, expected epoch 1, cause %0d, not ABORTING", what,
                       group, data, cause));
      env.apb.peek(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_ABORTS), data);
      ok &= data == 32'd1;
      ak_tb_log::check(data == 32'd1, $sformatf("%s: group %0d GRP_ABORTS %0d, expected 1", what, group,
                                                data));
    end

    // Copy of group 3 done, and its release served
    if (queued && operation == "claim") begin
      for (int n = 0; n < COPY_BOUND / 16; n++) begin
        env.apb.peek(ak_tb_regs::ctx_reg(RECEIVER_CTX, ak_tb_regs::CTX_JOBS), data);
        if (data == 32'h0) break;
        env.wait_cycles(16);
      end
      ok &= data == 32'h0;
      ak_tb_log::check(data == 32'h0, $sformatf("%s: copy of group %0d not done, CTX_JOBS 0x%08h", what,
                                                OUTSIDE_GROUP, data));
      env.wait_cycles(16);
    end

    // Owner and home of the bank
    env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * BANK), data);
    if (operation == "give_out" && applied) begin
      ok &= data[6:0] == {2'(OWN_GROUP), 5'(OUTSIDE_GROUP)} && data[14:8] == data[6:0];
      ak_tb_log::check(data[6:0] == {2'(OWN_GROUP), 5'(OUTSIDE_GROUP)} && data[14:8] == data[6:0], $sformatf(
                       "%s: give retired, bank %0d BANK_STAT 0x%08h, expected owner and final owner group %0d",
                       what, BANK, data, OUTSIDE_GROUP));
    end else begin
      ok &= data[6:5] == 2'(OWN_FREE) && data[14:13] == 2'(OWN_FREE);
      ak_tb_log::check(data[6:5] == 2'(OWN_FREE) && data[14:13] == 2'(OWN_FREE), $sformatf(
                       "%s: %s, bank %0d BANK_STAT 0x%08h, expected owner and final owner FREE", what,
                       applied ? "operation retired" : "operation squashed", BANK, data));
    end
    ok &= data[22:21] == 2'(OWN_FREE) && data[26:24] == data[30:28];
    ak_tb_log::check(data[22:21] == 2'(OWN_FREE) && data[26:24] == data[30:28], $sformatf(
                     "%s: bank %0d BANK_STAT 0x%08h, expected home FREE and no ticket waiting", what, BANK,
                     data));
    if (env.model.active) begin
      owner = env.model.bank_owner(BANK);
      ok &= data[6:0] == owner[6:0];
      ak_tb_log::check(data[6:0] == owner[6:0], $sformatf(
                       "%s: bank %0d BANK_STAT 0x%08h, model owner kind %0d id %0d", what, BANK, data,
                       owner[6:5], owner[4:0]));
    end

    // Bank of the copy back home
    if (queued) begin
      env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * (BANK + 1)), data);
      ok &= data[6:5] == 2'(OWN_FREE) && data[14:13] == 2'(OWN_FREE) && data[26:24] == data[30:28];
      ak_tb_log::check(data[6:5] == 2'(OWN_FREE) && data[14:13] == 2'(OWN_FREE) && data[26:24] == data[30:28],
                       $sformatf("%s: bank %0d BANK_STAT 0x%08h, expected FREE and no ticket waiting", what,
                                 BANK + 1, data));
    end

    // BANK posted to a receiver outside the set only when the give took effect
    env.apb.peek(ak_tb_regs::ctx_reg(RECEIVER_CTX, ak_tb_regs::CTX_EVENTS), events);
    if (operation == "give_out") begin
      ok &= (events[6] == 1'b1) == applied;
      ak_tb_log::check((events[6] == 1'b1) == applied, $sformatf(
                       "%s: give %s, receiver CTX_EVENTS 0x%08h, BANK expected %s", what,
                       applied ? "retired" : "squashed", events, applied ? "pending" : "clear"));
    end else if ((operation != "give_in" || queued) && !(queued && operation == "claim")) begin
      ok &= events[6] == 1'b0;
      ak_tb_log::check(events[6] == 1'b0, $sformatf("%s: receiver CTX_EVENTS 0x%08h, BANK not expected",
                                                    what, events));
    end

    // Contexts waiting again
    for (int ctx = OWNER_CTX; ctx <= RECEIVER_CTX; ctx++) begin
      env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), data);
      ok &= data[2:0] == 3'(CS_WAITING);
      ak_tb_log::check(data[2:0] == 3'(CS_WAITING), $sformatf("%s: ctx %0d CTX_STATUS 0x%08h, expected WAITING",
                                                              what, ctx, data));
    end
    env.apb.peek(ak_tb_regs::ctx_reg(OWNER_CTX, ak_tb_regs::CTX_JOBS), data);
    ok &= data == 32'h0;
    ak_tb_log::check(data == 32'h0, $sformatf("%s: CTX_JOBS 0x%08h after the abort", what, data));
    env.apb.peek(ak_tb_regs::STATUS, data);
    ok &= data[2];
    ak_tb_log::check(data[2], $sformatf("%s: STATUS 0x%08h without SCHED_IDLE", what, data));

    // A later abort of another group
    env.apb.write(ak_tb_regs::grp_reg(OTHER_GROUP, ak_tb_regs::GRP_CMD), 32'h4, status, 4'hf, 0);
    other_write = now;
    wait_until(other_write + ABORT_BOUND);
    env.apb.peek(ak_tb_regs::grp_reg(OTHER_GROUP, ak_tb_regs::GRP_ABORTS), data);
    ok &= data == 32'd1 && other_restart >= 0;
    ak_tb_log::check(data == 32'd1 && other_restart >= 0, $sformatf(
                     "%s: abort of group %0d after it not complete within %0d cycles (GRP_ABORTS %0d, restart %0d)",
                     what, OTHER_GROUP, ABORT_BOUND, data, other_restart));
    if (operation == "give_out" && applied) begin
      env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * BANK), data);
      ok &= data[6:0] == {2'(OWN_GROUP), 5'(OUTSIDE_GROUP)};
      ak_tb_log::check(data[6:0] == {2'(OWN_GROUP), 5'(OUTSIDE_GROUP)}, $sformatf(
                       "%s: bank %0d BANK_STAT 0x%08h after the abort of group %0d, expected group %0d",
                       what, BANK, data, OTHER_GROUP, OUTSIDE_GROUP));
    end
    if (!ok) begin
      rounds_failed++;
      report_state();
    end
  endtask

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // A first round places the abort late, after the operation has retired,
  // which gives the EX cycle and the cycles from place to t0
  task sweep();
    longint t0;
    int     place = 24;
    longint ex_cycle = -1;
    longint base_t0;
    int     base_place;
    bit     met[int];
    string  what = $sformatf("own_abort: %s%s", operation, queued ? " queued" : "");

    // Deadline of group 7 that misses with the ABORT of group 6
    if (two_groups) begin
      for (int lead = 0; lead <= 24 && miss_lead < 0; lead++) begin
        miss_lead = lead;
        round(place, t0, 1);
        if (first_set != (32'h1 << GROUP | 32'h1 << INSIDE_GROUP)) miss_lead = -1;
      end
      if (miss_lead < 0) begin
        ak_tb_log::error($sformatf("%s: no deadline of group %0d missed with the abort of group %0d", what,
                                   INSIDE_GROUP, GROUP));
        return;
      end
      ak_tb_log::info($sformatf("%s: GRP_DEADLINE place plus %0d misses with the abort", what, miss_lead));
    end

    for (int attempt = 0; attempt < 5 && ex_cycle < 0; attempt++) begin
      round(place, t0);
      if (t0 >= 0 && op_record >= 0 && op_record + 2 < t0) ex_cycle = op_record - OP_TO_REC;
      else place *= 2;
    end
    if (ex_cycle < 0) begin
      ak_tb_log::error($sformatf("%s: no round placed the abort after the operation", what));
      return;
    end
    base_t0    = t0;
    base_place = place;
    ak_tb_log::info($sformatf("%s: operation EX cycle %0d, place %0d gives t0 %0d", what, ex_cycle, place,
                              t0));

    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      int target = base_place + int'(ex_cycle + offset - base_t0);
      if (target < 0) begin
        ak_tb_log::error($sformatf("%s: offset %0d needs place %0d", what, offset, target));
        continue;
      end
      round(target, t0);
      if (t0 < 0) continue;
      met[int'(t0 - ex_cycle)] = 1;
      ak_tb_log::check((op_record >= 0) == (t0 > ex_cycle), $sformatf(
                       "%s: t0 at EX plus %0d, operation %s", what, int'(t0 - ex_cycle),
                       op_record >= 0 ? "retired" : "squashed"));
      if (op_record >= 0) begin
        ak_tb_log::check(op_record == ex_cycle + OP_TO_REC, $sformatf(
                         "%s: operation record at %0d, undisturbed at %0d", what, op_record,
                         ex_cycle + OP_TO_REC));
      end
    end
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      ak_tb_log::check(met.exists(offset), $sformatf("%s: no round met t0 at EX plus %0d", what, offset));
    end
  endtask

  virtual task body();
    void'($value$plusargs("operation=%s", operation));
    queued = $test$plusargs("queued");
    case (operation)
      "claim":    begin funct7 = 0; receiver = OUTSIDE_GROUP; end
      "give_out": begin funct7 = 1; receiver = OUTSIDE_GROUP; end
      "give_in":  begin funct7 = 1; receiver = INSIDE_GROUP; two_groups = 1; end
      "release":  begin funct7 = 2; receiver = OUTSIDE_GROUP; end
      default: begin
        ak_tb_log::error($sformatf("own_abort: unknown +operation=%s", operation));
        return;
      end
    endcase
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    fork
      monitor();
    join_none

    sweep();
    ak_tb_log::info($sformatf("%s, %0d rounds, %0d failed", what_of(), rounds_run, rounds_failed));
  endtask

endclass
