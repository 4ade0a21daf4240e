// =============================================================================
// ak_tb_tests_ring_abort.svh : ring release swept against an abort
// =============================================================================

// Channel 0 captures port 0 into bank 2 for group 1, with PRE 1,000 and a
// sample at every edge. ring_abort.S triggers the ring with full history by
// a store to CAP_TRIG, so the ring is full and dropping when the program,
// woken by a second POST, releases bank 2. A GRP_CMD ABORT of group 1 is
// placed so that t0 falls from two cycles before the release's EX cycle to
// five after it, one round per offset and every round from reset. A release
// in EX at t0 is squashed and the abort returns the ring. A later one
// retires and returns the ring itself, ticketed before the abort. Without a
// held trigger every round must end with the ring owned by its channel,
// ARMED with FILL 1,024.
// The model answers CAP_TRIGIDX and CAP_REL on every APB read. CAP_STAT,
// CAP_FILL, CAP_WRIDX and CAP_DROP, which the scoreboard leaves unchecked,
// and the ring words are compared with the model with the strobes held.
// With +held a second trigger is held while the ring drops, so the ring may
// end handed to the restarted group, and its owner and state are then taken
// from the model alone.
class ak_test_ring_abort extends ak_tb_test;

  localparam int        CTX           = 0;
  localparam int        GROUP         = 1;
  localparam int        CHAN          = 0;
  localparam int        PORT          = 0;
  localparam int        RING_BANK     = 2;
  localparam int        RING          = 1024;
  localparam int        PRE           = 1000;
  localparam int        SAMPLES       = 6000;
  localparam int        FIRST_OFFSET  = -2;
  localparam int        LAST_OFFSET   = 5;
  localparam int        ABORT_BOUND   = 64;
  localparam int        TO_RECORD     = 3;
  localparam int        START_BOUND   = 400;
  localparam int        WORDS_READ    = 24;
  localparam bit [31:0] INSN_RELEASE  = 32'h0404_100B;
  localparam int        OWNER_CHAN    = 32'(OWN_CHAN) << 5 | CHAN;

  longint now;
  longint release_record;
  longint first_cycle;
  longint restart_cycle;
  longint owner_back;
  longint first_write;
  bit     dropping;
  bit     watch;
  bit     held;

  int     rounds_run;
  int     rounds_failed;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Trace monitor
  // ===========================================================================

  task monitor();
    retire_t      rec;
    abort_trace_t abt;
`ifndef AK_TB_CAPTURE
    // Builds without the capture trace, such as the unit testbenches that
    // take this package, cannot run this test
    $error("ring_abort: the capture trace is not in this build");
    return;
`endif
    forever begin
      @(env.trc_vif.cb);
      if (!env.trc_vif.cb.rst_n) begin
        now = 0;
        continue;
      end
      now++;
      rec = env.trc_vif.cb.rec;
      abt = env.trc_vif.cb.abt;
      if (rec.valid === 1'b1 && rec.ctx == 3'(CTX) && rec.insn == INSN_RELEASE && release_record < 0) begin
        release_record = now;
      end
`ifdef AK_TB_CAPTURE
      // ring owner and the first write after the drops, both as the trace shows them
      if (watch) begin
        if (owner_back < 0 && int'(env.trc_vif.cb.bank_stat[RING_BANK].owner) == OWNER_CHAN) owner_back = now;
      end
      if (env.trc_vif.cb.cap.drop[CHAN][PORT] === 1'b1) dropping = 1;
      if (dropping && first_write < 0 && env.trc_vif.cb.cap.wr[PORT].valid === 1'b1 &&
          env.trc_vif.cb.cap.wr[PORT].chan == 1'(CHAN)) begin
        first_write = now;
      end
`endif
      if (abt.first_valid === 1'b1 && abt.first_groups[GROUP] === 1'b1 && first_cycle < 0) first_cycle = now;
      if (abt.restart_valid === 1'b1 && abt.restart_groups[GROUP] === 1'b1 && restart_cycle < 0) begin
        restart_cycle = now;
      end
    end
  endtask

  task wait_until(longint cycle);
    while (now < cycle) @(env.trc_vif.cb);
  endtask

  task cap_write(bit [7:0] offset, bit [31:0] value);
    env.apb.poke(ak_tb_regs::cap_reg(CHAN, offset), value);
  endtask

  task cap_read(bit [7:0] offset, output bit [31:0] data);
    env.apb.peek(ak_tb_regs::cap_reg(CHAN, offset), data);
  endtask

  // For registers that the scoreboard leaves unchecked, read with the
  // strobes held so that the model's value is exact
  task cap_match(bit [7:0] offset, string name, string what, inout bit good);
    bit [31:0] data;
    bit [31:0] expected;
    cap_read(offset, data);
    void'(env.model.apb_read(ak_tb_regs::cap_reg(CHAN, offset), expected));
    good &= data == expected;
    ak_tb_log::check(data == expected, $sformatf("%s: %s 0x%08h, model 0x%08h", what, name, data, expected));
  endtask

  // ===========================================================================
  // One round
  // ===========================================================================

  // place is the APB gap before GRP_CMD ABORT, counted from the POST that
  // lets the program release the ring
  task round(int place, output longint t0);
    bit [31:0]   data;
    bit [31:0]   wr;
    int          mismatches;
    bit          ok;
    bit          good = 1;
    bit          reached;
    apb_status_e status;
    string       what = $sformatf("ring_abort: place %0d", place);

    release_record = -1;
    first_cycle    = -1;
    restart_cycle  = -1;
    owner_back     = -1;
    first_write    = -1;
    dropping       = 0;
    watch          = 0;
    t0             = -1;
    rounds_run++;

    env.samples.enabled = 0;
    env.reset(4);
    env.samples.port[PORT].gen_random(SAMPLES);
    env.apb.poke(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    boot_program("ring_abort", CTX, GROUP);

    // armed ring with full history
    cap_write(ak_tb_regs::CAP_CFG, (32'(GROUP) << 8) | (32'h1 << PORT));
    cap_write(ak_tb_regs::CAP_BANKS, 32'(RING_BANK) << (4 * PORT));
    cap_write(ak_tb_regs::CAP_PRE, 32'(PRE));
    cap_write(ak_tb_regs::CAP_CTRL, 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(CHAN, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, ok);
    ak_tb_log::check(ok, $sformatf("%s: channel %0d not ARMED", what, CHAN));
    if (!ok) begin
      rounds_failed++;
      return;
    end
    env.samples.enabled = 1;
    env.wait_cycles(RING + 64);

    // trigger by the program, then a full ring that drops
    env.apb.poke(ak_tb_regs::POST, 32'h1 << CTX);
    env.apb.poll(ak_tb_regs::cap_reg(CHAN, ak_tb_regs::CAP_STAT), 32'h7, 32'h4, 200, ok);
    ak_tb_log::check(ok, $sformatf("%s: channel %0d not TRIGGERED", what, CHAN));
    if (!ok) begin
      rounds_failed++;
      return;
    end
    cap_read(ak_tb_regs::CAP_TRIGIDX, data);
    cap_read(ak_tb_regs::CAP_REL, data);
    cap_read(ak_tb_regs::CAP_WRIDX, data);
    cap_read(ak_tb_regs::CAP_FILL, data);
    wait_state(ST_READY, 40, reached);
    if (!reached) begin
      rounds_failed++;
      return;
    end
    env.wait_cycles(64);
    cap_read(ak_tb_regs::CAP_FILL, data);
    ak_tb_log::check(data == 32'(RING), $sformatf("%s: CAP_FILL %0d before the release, expected %0d", what,
                                                  data, RING));
    cap_read(ak_tb_regs::CAP_DROP, data);
    ak_tb_log::check(data != 0, $sformatf("%s: CAP_DROP 0 before the release", what));

    // A trigger taken while every sample drops is held with AGE 0, so the
    // edge at which it is taken does not matter.
    if (held) begin
      cap_write(ak_tb_regs::CAP_TRIG, 32'h1);
      cap_read(ak_tb_regs::CAP_STAT, data);
      ak_tb_log::check(data[4], $sformatf("%s: CAP_STAT 0x%08h without HELD", what, data));
    end

    // release and abort
    watch = 1;
    env.apb.poke(ak_tb_regs::POST, 32'h1 << CTX);
    env.apb.write(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_CMD), 32'h4, status, 4'hf, place);
    ak_tb_log::check(status == APB_OKAY, $sformatf("%s: GRP_CMD write ended %s", what, status.name()));
    for (int n = 0; n < START_BOUND && first_cycle < 0; n++) @(env.trc_vif.cb);
    if (first_cycle < 0) begin
      ak_tb_log::error($sformatf("%s: no abort of group %0d started", what, GROUP));
      rounds_failed++;
      return;
    end
    t0 = first_cycle;
    wait_until(t0 + ABORT_BOUND);
    ak_tb_log::info($sformatf("%s: t0 %0d, release record %0d, restart %0d, ring owner back %0d, first write %0d",
                              what, t0, release_record, restart_cycle, owner_back, first_write));
    ok = restart_cycle >= 0 && restart_cycle - t0 <= ABORT_BOUND;
    good &= ok;
    ak_tb_log::check(ok, $sformatf("%s: group %0d not restarted %0d cycles after t0 %0d (restart %0d)",
                                   what, GROUP, ABORT_BOUND, t0, restart_cycle));

    // ring and channel after the sequence
    env.samples.pause();
    env.wait_cycles(16);
    env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * RING_BANK), data);
    ok = data[6:0] == 7'(env.model.bank_owner(RING_BANK)) && data[26:24] == data[30:28];
    good &= ok;
    ak_tb_log::check(ok, $sformatf("%s: bank %0d BANK_STAT 0x%08h, model owner 0x%02h, expected no ticket", what,
                                   RING_BANK, data, 7'(env.model.bank_owner(RING_BANK))));
    if (!held) begin
      ok = data[6:5] == 2'(OWN_CHAN) && data[4:0] == 5'(CHAN) && data[22:21] == 2'(OWN_CHAN) &&
           data[20:16] == 5'(CHAN) && data[14:13] == 2'(OWN_CHAN) && data[12:8] == 5'(CHAN);
      good &= ok;
      ak_tb_log::check(ok, $sformatf("%s: bank %0d BANK_STAT 0x%08h, expected owner and home channel %0d", what,
                                     RING_BANK, data, CHAN));
      cap_read(ak_tb_regs::CAP_STAT, data);
      ok = data[2:0] == 3'h2 && data[5:4] == 2'b00;
      good &= ok;
      ak_tb_log::check(ok, $sformatf("%s: CAP_STAT 0x%08h, expected ARMED, no HELD or ABORT_WAIT", what, data));
      cap_read(ak_tb_regs::CAP_FILL, data);
      good &= data == 32'(RING);
      ak_tb_log::check(data == 32'(RING), $sformatf("%s: CAP_FILL %0d after the abort, expected %0d", what, data,
                                                    RING));
    end
    cap_match(ak_tb_regs::CAP_STAT, "CAP_STAT", what, good);
    cap_match(ak_tb_regs::CAP_FILL, "CAP_FILL", what, good);
    cap_match(ak_tb_regs::CAP_WRIDX, "CAP_WRIDX", what, good);
    cap_match(ak_tb_regs::CAP_DROP, "CAP_DROP", what, good);
    cap_read(ak_tb_regs::CAP_TRIGIDX, data);
    cap_read(ak_tb_regs::CAP_REL, data);
    env.samples.resume();
    env.apb.peek(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_ABORTS), data);
    good &= data == 32'd1;
    ak_tb_log::check(data == 32'd1, $sformatf("%s: GRP_ABORTS %0d, expected 1", what, data));

    // The trace shows a write at X + 3 for the sample presented at X + 1 when
    // the return is taken before ABORT_WAIT, and otherwise after the re-arm.
    ok = first_write >= 0 && owner_back >= 0 && (first_write == owner_back + 3 || first_write > restart_cycle);
    good &= ok;
    ak_tb_log::check(ok, $sformatf("%s: first write after the drops at %0d, ring owner shown at %0d, restart %0d",
                                   what, first_write, owner_back, restart_cycle));

    // samples captured afterwards
    env.wait_cycles(200);
    env.samples.pause();
    env.wait_cycles(16);
    cap_read(ak_tb_regs::CAP_WRIDX, wr);
    cap_read(ak_tb_regs::CAP_DROP, data);
    cap_read(ak_tb_regs::CAP_FILL, data);
    mismatches = 0;
    for (int back = 1; back <= WORDS_READ; back++) begin
      bit [ADDR_W-1:0] addr = ak_tb_regs::bank_word(RING_BANK, int'((wr - 32'(back)) % RING));
      bit [31:0]       word;
      env.apb.peek(addr, word);
      if (!env.model.active || !env.model.word_known(addr) || word == env.model.read_word(addr)) continue;
      if (mismatches == 0) begin
        ak_tb_log::info($sformatf("%s: ring word %0d read 0x%08h, model 0x%08h", what,
                                  int'((wr - 32'(back)) % RING), word, env.model.read_word(addr)));
      end
      mismatches++;
    end
    good &= mismatches == 0;
    ak_tb_log::check(mismatches == 0, $sformatf("%s: %0d of the last %0d ring words differ from the model", what,
                                                mismatches, WORDS_READ));
    env.samples.resume();
    if (!good) begin
      rounds_failed++;
      report_state();
    end
  endtask

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // A first round places the abort late, after the release has retired,
  // which gives the EX cycle and the cycles from place to t0
  virtual task body();
    longint t0;
    int     place = 24;
    longint ex_cycle = -1;
    longint base_t0;
    int     base_place;
    bit     met[int];

    held = $test$plusargs("held");
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.samples.group_of[PORT] = PORT;
    env.samples.period[PORT]   = 1;
    fork
      monitor();
    join_none

    for (int attempt = 0; attempt < 5 && ex_cycle < 0; attempt++) begin
      round(place, t0);
      if (t0 >= 0 && release_record >= 0 && release_record + 2 < t0) ex_cycle = release_record - TO_RECORD;
      else place *= 2;
    end
    if (ex_cycle < 0) begin
      ak_tb_log::error("ring_abort: no round placed the abort after the release");
      return;
    end
    base_t0    = t0;
    base_place = place;
    ak_tb_log::info($sformatf("ring_abort: release EX cycle %0d, place %0d gives t0 %0d", ex_cycle, place, t0));

    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      int target = base_place + int'(ex_cycle + offset - base_t0);
      if (target < 0) begin
        ak_tb_log::error($sformatf("ring_abort: offset %0d needs place %0d", offset, target));
        continue;
      end
      round(target, t0);
      if (t0 < 0) continue;
      met[int'(t0 - ex_cycle)] = 1;
      ak_tb_log::info($sformatf("ring_abort: round at EX plus %0d done", int'(t0 - ex_cycle)));
      ak_tb_log::check((release_record >= 0) == (t0 > ex_cycle), $sformatf(
                       "ring_abort: t0 at EX plus %0d, release %s", int'(t0 - ex_cycle),
                       release_record >= 0 ? "retired" : "squashed"));
    end
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      ak_tb_log::check(met.exists(offset), $sformatf("ring_abort: no round met t0 at EX plus %0d", offset));
    end
    ak_tb_log::info($sformatf("ring_abort: %0d rounds, %0d failed", rounds_run, rounds_failed));
  endtask

endclass

class ak_tb_ring_abort_tests;

  static function ak_tb_test create(string name, ak_tb_env env);
    ak_test_ring_abort ring_abort;
    case (name)
      "ring_abort": begin ring_abort = new(env); return ring_abort; end
      default:      return ak_tb_mul_tests::create(name, env);
    endcase
  endfunction

endclass
