// =============================================================================
// ak_tb_tests_leave.svh : CTX_CTRL writes swept across context leaves
// =============================================================================

// dv/tests/cases/fw/ctx_leave.S: ctx 1 (yielder) posts ctx 0 (waiter) and
// yields to it, and ctx 0 takes the event and waits again, so each leaves
// the controller once a turn, ctx 1 by a yield and ctx 0 by a wait. One
// CTX_CTRL write is made per point, started a swept number of cycles after
// the first retire record of a yielder turn, over one turn and a margin.
//
// The state that a write meets is found in two ways, which must agree. A
// CTX_STATUS read shows the state with the records of the cycles before it
// applied. A HALT of a READY context raises DEBUG (enabled on o_irq) two
// cycles after the write, and a HALT of a RUNNING context two cycles after
// the leave that takes it, which comes later. The leave of a switching
// yield and the run of the waiter fall in one cycle.
//
// The swept command (+command=step or resume) is then held to the register
// map applied after a leave of the same cycle. HALT and STEP of a context
// that is not RUNNING makes it retire exactly one instruction and halt
// again. HALT and STEP of a RUNNING context halts it at its next leave with
// the STEP ignored. HALT and RESUME never stops the context, and one that
// was WAITING is READY afterwards, which a CTX_STATUS read right after the
// write shows against the same read made without a write.
class ak_test_ctx_ctrl_at_leave extends ak_tb_test;

  localparam int        WAITER     = 0;
  localparam int        YIELDER    = 1;
  localparam bit [31:0] CMD_HALT   = 32'h2;
  localparam bit [31:0] CMD_RESUME = 32'h4;
  localparam bit [31:0] CMD_STEP   = 32'h8;
  localparam int        LEARN      = 800;
  localparam int        SYNC_TURNS = 40;
  localparam int        READ_SPAN  = 24;

  // Steady loop
  int        turn_len[2];
  int        period;
  int        window;
  realtime   clock_period;

  // Last point
  realtime   sync_time;
  int        rise;
  int        records;
  int        read_offset;
  bit [31:0] read_status;
  bit [31:0] final_status;

  // HALT alone, per context and offset
  int        latency[2][];
  bit        running[2][];
  int        leaves[2][$];
  int        runs[2][$];
  int        irq_base;

  // CTX_STATUS state read at each offset with no write
  int        natural[2][];

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  static function string state_name(int state);
    ctx_state_e value = ctx_state_e'(state);
    return value.name();
  endfunction

  // ===========================================================================
  // Loop timing
  // ===========================================================================

  // Turn lengths in retire records and the period in cycles, each required
  // to repeat over the last three turns
  task learn(output bit ok);
    retire_t rec;
    int      last = -1;
    int      count = 0;
    int      lengths[2][$];
    realtime starts[$];
    realtime first_edge;

    ok = 0;
    @(env.trc_vif.cb);
    first_edge = $realtime;
    for (int n = 1; n <= LEARN; n++) begin
      @(env.trc_vif.cb);
      rec = env.trc_vif.cb.rec;
      if (rec.valid !== 1'b1) continue;
      if (int'(rec.ctx) != last) begin
        if (last >= 0) lengths[last].push_back(count);
        if (int'(rec.ctx) == YIELDER) starts.push_back($realtime);
        last  = int'(rec.ctx);
        count = 0;
      end
      count++;
    end
    clock_period = ($realtime - first_edge) / LEARN;

    if (lengths[WAITER].size() < 4 || lengths[YIELDER].size() < 4 || starts.size() < 4) begin
      ak_tb_log::error($sformatf("leave: loop not running, %0d waiter and %0d yielder turns in %0d cycles",
                                 lengths[WAITER].size(), lengths[YIELDER].size(), LEARN));
      return;
    end
    for (int ctx = 0; ctx < 2; ctx++) begin
      int size = lengths[ctx].size();
      turn_len[ctx] = lengths[ctx][size - 1];
      for (int n = size - 3; n < size; n++) begin
        if (lengths[ctx][n] != turn_len[ctx]) begin
          ak_tb_log::error($sformatf("leave: ctx %0d turns of %0d and %0d records", ctx,
                                     lengths[ctx][n], turn_len[ctx]));
          return;
        end
      end
    end
    period = int'((starts[starts.size() - 1] - starts[starts.size() - 2]) / clock_period);
    for (int n = starts.size() - 3; n < starts.size(); n++) begin
      int gap = int'((starts[n] - starts[n - 1]) / clock_period);
      if (gap != period) begin
        ak_tb_log::error($sformatf("leave: yielder turns %0d and %0d cycles apart", gap, period));
        return;
      end
    end
    window = period + 6;
    ak_tb_log::info($sformatf("leave: turns of %0d (waiter) and %0d (yielder) records, period %0d cycles",
                              turn_len[WAITER], turn_len[YIELDER], period));
    ok = 1;
  endtask

  // Returns in the cycle that samples the first record of a yielder turn,
  // once the turns before it of both contexts had their steady lengths
  task sync(output bit found);
    retire_t rec;
    int      last = -1;
    int      count[2] = '{0, 0};
    int      seen[2]  = '{-1, -1};

    found = 0;
    for (int n = 0; n < SYNC_TURNS * period; n++) begin
      @(env.trc_vif.cb);
      rec = env.trc_vif.cb.rec;
      if (rec.valid !== 1'b1) continue;
      if (int'(rec.ctx) != last) begin
        if (last >= 0) seen[last] = count[last];
        if (int'(rec.ctx) == YIELDER && seen[WAITER] == turn_len[WAITER] &&
            seen[YIELDER] == turn_len[YIELDER]) begin
          sync_time = $realtime;
          found = 1;
          return;
        end
        last = int'(rec.ctx);
        count[last] = 0;
      end
      count[last]++;
    end
    ak_tb_log::error($sformatf("leave: no steady turn in %0d cycles", SYNC_TURNS * period));
    report_state();
  endtask

  // ===========================================================================
  // One point
  // ===========================================================================

  // Writes command to ctx offset cycles after the sync record, and with
  // read_after reads CTX_STATUS right after it. A command of zero makes the
  // read alone at that offset.
  task point(int ctx, bit [31:0] command, int offset, bit read_after, int watch, output bit ok);
    sync(ok);
    if (!ok) return;
    if (env.trc_vif.cb.irq !== 1'b0) begin
      ak_tb_log::error("leave: o_irq high at the start of a point");
      ok = 0;
      return;
    end
    rise        = -1;
    records     = 0;
    read_offset = -1;
    fork
      begin
        apb_status_e status;
        repeat (offset) @(env.trc_vif.cb);
        if (command != 0) begin
          env.apb.write(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_CTRL), command, status, 4'hf, 0);
          ak_tb_log::check(status == APB_OKAY, $sformatf("leave: CTX_CTRL write ended %s", status.name()));
        end
        if (read_after || command == 0) begin
          read_offset = int'(($realtime - sync_time) / clock_period);
          env.apb.read(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), read_status, status, 0);
          ak_tb_log::check(status == APB_OKAY, $sformatf("leave: CTX_STATUS read ended %s", status.name()));
        end
      end
      begin
        for (int e = 1; e <= watch; e++) begin
          @(env.trc_vif.cb);
          if (env.trc_vif.cb.rec.valid === 1'b1 && int'(env.trc_vif.cb.rec.ctx) == ctx) records++;
          if (rise < 0 && env.trc_vif.cb.irq === 1'b1) rise = e;
        end
      end
    join
    env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), final_status);
  endtask

  // Clears DEBUG and lets a halted context run on
  task restore(int ctx);
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h1 << IRQ_DEBUG);
    if (final_status[2:0] == 3'(CS_HALTED)) begin
      env.apb.poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_CTRL), CMD_RESUME);
    end
  endtask

  // ===========================================================================
  // Calibration
  // ===========================================================================

  task halt_sweep(int ctx, output bit ok);
    latency[ctx] = new[window];
    for (int offset = 0; offset < window; offset++) begin
      point(ctx, CMD_HALT, offset, 0, offset + 16, ok);
      if (!ok) return;
      ak_tb_log::check(rise >= 0, $sformatf("leave: HALT of ctx %0d at offset %0d raised no DEBUG", ctx,
                                            offset));
      ak_tb_log::check(final_status[5:0] == 6'(CS_HALTED), $sformatf(
                       "leave: HALT of ctx %0d at offset %0d left CTX_STATUS 0x%08h", ctx, offset,
                       final_status));
      latency[ctx][offset] = rise - offset;
      restore(ctx);
    end
  endtask

  // A read shows the state with the records of the cycles before it
  // applied, so the state that a write of offset d meets is read at d + 1
  function bit read_running(int ctx, int offset);
    return natural[ctx][offset + 1] == int'(CS_RUNNING);
  endfunction

  // The DEBUG delay of HALT is taken from the offsets at which the context
  // reads READY in the cycle of the write and after it. Every later DEBUG
  // marks a RUNNING context, which halts at its next leave. A HALT of a
  // WAITING context may raise DEBUG earlier.
  task classify(int ctx, output bit ok);
    string text = "";
    int    other = 1 - ctx;
    int    other_runs[$];
    int    other_leaves[$];

    ok = 0;
    irq_base = 1 << 30;
    for (int offset = 1; offset < window; offset++) begin
      if (natural[ctx][offset] == int'(CS_READY) && natural[ctx][offset + 1] == int'(CS_READY) &&
          latency[ctx][offset] < irq_base) begin
        irq_base = latency[ctx][offset];
      end
    end
    if (irq_base == 1 << 30) begin
      ak_tb_log::error($sformatf("leave: ctx %0d never reads READY in the window", ctx));
      return;
    end

    running[ctx] = new[window];
    leaves[ctx].delete();
    runs[ctx].delete();
    for (int offset = 0; offset < window; offset++) begin
      running[ctx][offset] = latency[ctx][offset] > irq_base;
      text = {text, $sformatf(" %0d", latency[ctx][offset] - irq_base)};
      if (offset == 0) continue;
      if (running[ctx][offset] && !running[ctx][offset - 1]) runs[ctx].push_back(offset);
      if (!running[ctx][offset] && running[ctx][offset - 1]) leaves[ctx].push_back(offset);
      if (read_running(other, offset) && !read_running(other, offset - 1)) other_runs.push_back(offset);
      if (!read_running(other, offset) && read_running(other, offset - 1)) other_leaves.push_back(offset);
    end
    ak_tb_log::info($sformatf("leave: ctx %0d DEBUG delay after HALT by offset:%s", ctx, text));
    ak_tb_log::info($sformatf("leave: ctx %0d runs at %p and leaves at %p, ctx %0d runs at %p and leaves at %p",
                              ctx, runs[ctx], leaves[ctx], other, other_runs, other_leaves));
    if (leaves[ctx].size() == 0 || runs[ctx].size() == 0) begin
      ak_tb_log::error($sformatf("leave: the window does not hold a run and a leave of ctx %0d", ctx));
      return;
    end

    for (int offset = 0; offset < window; offset++) begin
      ak_tb_log::check(read_running(ctx, offset) == running[ctx][offset], $sformatf(
                       "leave: ctx %0d at offset %0d is %sRUNNING by its DEBUG delay, but CTX_STATUS reads %s at %0d",
                       ctx, offset, running[ctx][offset] ? "" : "not ",
                       state_name(natural[ctx][offset + 1]), offset + 1));
    end

    // A yield that switches sends the leave and the next run in one cycle
    if (ctx == YIELDER) begin
      for (int n = 0; n < leaves[ctx].size(); n++) begin
        bit found = 0;
        for (int k = 0; k < other_runs.size(); k++) found |= other_runs[k] == leaves[ctx][n];
        ak_tb_log::check(found, $sformatf("leave: yield leave at offset %0d is not a run of the waiter (%p)",
                                          leaves[ctx][n], other_runs));
      end
    end else begin
      for (int n = 0; n < runs[ctx].size(); n++) begin
        bit found = 0;
        for (int k = 0; k < other_leaves.size(); k++) found |= other_leaves[k] == runs[ctx][n];
        ak_tb_log::check(found, $sformatf("leave: waiter run at offset %0d is not a yield leave (%p)",
                                          runs[ctx][n], other_leaves));
      end
    end

    // A HALT in the cycle of a leave finds the state that the leave makes,
    // as a HALT one cycle later does
    for (int n = 0; n < leaves[ctx].size(); n++) begin
      int offset = leaves[ctx][n];
      if (offset + 1 >= window || running[ctx][offset + 1]) continue;
      ak_tb_log::check(latency[ctx][offset] == latency[ctx][offset + 1], $sformatf(
                       "leave: HALT of ctx %0d in the cycle of its leave (offset %0d) has DEBUG delay %0d, but %0d at offset %0d, where it is %s",
                       ctx, offset, latency[ctx][offset] - irq_base, latency[ctx][offset + 1] - irq_base,
                       offset + 1, state_name(natural[ctx][offset + 2])));
    end
    ok = 1;
  endtask

  // Records of ctx after the sync record once m of its leaves in the window
  // have passed
  function int done_after(int ctx, int m);
    int first = ctx == YIELDER ? turn_len[ctx] - 1 : turn_len[ctx];
    return m == 0 ? 0 : first + (m - 1) * turn_len[ctx];
  endfunction

  function int leaves_by(int ctx, int offset);
    int m = 0;
    for (int n = 0; n < leaves[ctx].size(); n++) if (leaves[ctx][n] <= offset) m++;
    return m;
  endfunction

  // ===========================================================================
  // Swept commands
  // ===========================================================================

  task step_sweep(int ctx, output bit ok);
    string text = "";
    for (int offset = 0; offset < window; offset++) begin
      int m = leaves_by(ctx, offset);
      int expected;
      point(ctx, CMD_HALT | CMD_STEP, offset, 0, offset + period + 16, ok);
      if (!ok) return;
      text = {text, $sformatf(" %0d", records)};
      ak_tb_log::check(final_status[5:0] == 6'(CS_HALTED), $sformatf(
                       "leave: HALT+STEP of ctx %0d at offset %0d left CTX_STATUS 0x%08h", ctx, offset,
                       final_status));
      if (!running[ctx][offset]) begin
        expected = done_after(ctx, m) + 1;
        ak_tb_log::check(records == expected, $sformatf(
                         "leave: HALT+STEP of ctx %0d at offset %0d, not RUNNING after %0d leaves: %0d records, expected %0d (one step)",
                         ctx, offset, m, records, expected));
      end else begin
        ak_tb_log::check(records >= done_after(ctx, m) && records <= done_after(ctx, m + 1), $sformatf(
                         "leave: HALT+STEP of ctx %0d at offset %0d, RUNNING after %0d leaves: %0d records, expected %0d to %0d (halt at the next leave)",
                         ctx, offset, m, records, done_after(ctx, m), done_after(ctx, m + 1)));
      end
      ak_tb_log::check(rise - offset == latency[ctx][offset], $sformatf(
                       "leave: HALT+STEP of ctx %0d at offset %0d has DEBUG delay %0d, HALT alone %0d",
                       ctx, offset, rise - offset - irq_base, latency[ctx][offset] - irq_base));
      restore(ctx);
    end
    ak_tb_log::info($sformatf("leave: ctx %0d records after HALT+STEP by offset:%s", ctx, text));
  endtask

  task natural_sweep(int ctx, int span, output bit ok);
    string text = "";
    natural[ctx] = new[span];
    for (int offset = 0; offset < span; offset++) begin
      point(ctx, 0, offset, 1, 0, ok);
      if (!ok) return;
      ak_tb_log::check(read_offset == offset, $sformatf("leave: read started at offset %0d, not %0d",
                                                        read_offset, offset));
      natural[ctx][offset] = int'(read_status[2:0]);
      text = {text, $sformatf(" %0d", natural[ctx][offset])};
    end
    ak_tb_log::info($sformatf("leave: ctx %0d CTX_STATUS state read by offset:%s", ctx, text));
  endtask

  task resume_sweep(int ctx, output bit ok);
    string text = "";
    for (int offset = 0; offset < window; offset++) begin
      int seen;
      int expected;
      int m = leaves_by(ctx, offset);
      point(ctx, CMD_HALT | CMD_RESUME, offset, 1, offset + period + 16, ok);
      if (!ok) return;
      ak_tb_log::check(final_status[2:0] != 3'(CS_HALTED) && !final_status[4], $sformatf(
                       "leave: HALT+RESUME of ctx %0d at offset %0d left CTX_STATUS 0x%08h", ctx, offset,
                       final_status));
      ak_tb_log::check(records >= done_after(ctx, m + 1), $sformatf(
                       "leave: HALT+RESUME of ctx %0d at offset %0d: %0d records, the loop stopped", ctx,
                       offset, records));
      if (read_offset < 0 || read_offset >= natural[ctx].size()) begin
        ak_tb_log::error($sformatf("leave: read at offset %0d outside the natural sweep", read_offset));
        continue;
      end
      seen     = int'(read_status[2:0]);
      text     = {text, $sformatf(" %0d", seen)};
      expected = natural[ctx][read_offset];
      if (!running[ctx][offset] && expected == int'(CS_WAITING)) expected = int'(CS_READY);
      ak_tb_log::check(seen == expected, $sformatf(
                       "leave: HALT+RESUME of ctx %0d at offset %0d (%s when taken): read at %0d shows %s, expected %s (%s without the write)",
                       ctx, offset, running[ctx][offset] ? "RUNNING" : "not RUNNING", read_offset,
                       state_name(seen), state_name(expected), state_name(natural[ctx][read_offset])));
      restore(ctx);
    end
    ak_tb_log::info($sformatf("leave: ctx %0d state read after HALT+RESUME by offset:%s", ctx, text));
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    bit    ok;
    string command = "step";
    string target  = "yielder";
    int    ctx;

    void'($value$plusargs("command=%s", command));
    void'($value$plusargs("target=%s", target));
    ctx = target == "waiter" ? WAITER : YIELDER;

    env.sb.set_live(RGN_DTCM, 1);
    env.reset(4);
    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "ctx_leave.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "ctx_leave.dtcm.hex"), ok);
    if (!ok) return;
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, 32'h1 << IRQ_DEBUG);
    env.apb.boot_ctx(WAITER, 32'(ITCM_BASE), FW_STACK, 1);
    env.apb.boot_ctx(YIELDER, 32'(ITCM_BASE), FW_STACK - 32'h100, 2);

    learn(ok);
    if (!ok) return;
    natural_sweep(ctx, command == "resume" ? window + READ_SPAN : window + 2, ok);
    if (!ok) return;
    natural_sweep(1 - ctx, window + 2, ok);
    if (!ok) return;
    halt_sweep(ctx, ok);
    if (!ok) return;
    classify(ctx, ok);
    if (!ok) return;

    ak_tb_log::info($sformatf("leave: HALT+%s swept over ctx %0d (%s), offsets 0 to %0d",
                              command == "resume" ? "RESUME" : "STEP", ctx, target, window - 1));
    if (command == "resume") begin
      resume_sweep(ctx, ok);
    end else begin
      step_sweep(ctx, ok);
    end
  endtask

endclass

// ===========================================================================
// Test names
// ===========================================================================

class ak_tb_leave_tests;

  static function ak_tb_test create(string name, ak_tb_env env);
    ak_test_ctx_ctrl_at_leave at_leave;
    case (name)
      "ctx_ctrl_at_leave": begin at_leave = new(env); return at_leave; end
      default:             return null;
    endcase
  endfunction

endclass
