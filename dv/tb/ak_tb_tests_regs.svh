// =============================================================================
// ak_tb_tests_regs.svh : slack, capture loss and AGC registers
// =============================================================================

// ===========================================================================
// Slack load after done
// ===========================================================================

// dv/tests/cases/fw/slack_load.S rearms group 1 with 5,000, spins 20 turns,
// executes done and loads GRP_MIN_SLACK with GAP instructions between them.
// Each gap runs from its own reset, so that every load follows the only
// done of the group. The scoreboard holds the load to the model's slack.
class ak_test_slack_load extends ak_tb_test;

  localparam bit [ADDR_W-1:0] GAP     = 20'h1_1F40;
  localparam bit [ADDR_W-1:0] LOADED  = 20'h1_1F44;
  localparam int              REARM   = 5000;
  localparam int              GROUP   = 1;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit        ok;
    bit [31:0] loaded;
    bit [31:0] slack;

    env.sb.set_live(RGN_DTCM, 1);
    for (int gap = 0; gap <= 2; gap++) begin
      env.reset(4);
      env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "slack_load.itcm.hex"),
                         env.cfg.path(env.cfg.fw_dir, "slack_load.dtcm.hex"), ok);
      if (!ok) return;
      env.apb.poke(GAP, 32'(gap));
      env.apb.poke(LOADED, 32'h0);
      env.apb.poke(MBOX_STATE, ST_BOOT);
      env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, GROUP);
      wait_state(ST_DONE, 200, ok);
      if (!ok) return;

      env.apb.peek(LOADED, loaded);
      env.apb.peek(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_MIN_SLACK), slack);
      ak_tb_log::info($sformatf("slack: %0d between done and load, loaded 0x%08h, APB 0x%08h", gap,
                                loaded, slack));
      ak_tb_log::check(slack != 32'h7FFF_FFFF && $signed(slack) > 0 && $signed(slack) < REARM,
                       $sformatf("slack: GRP_MIN_SLACK 0x%08h after a rearm of %0d", slack, REARM));
      ak_tb_log::check(loaded == slack, $sformatf(
                       "slack: load %0d instructions after done read 0x%08h, APB reads 0x%08h", gap,
                       loaded, slack));
    end
  endtask

endclass

// ===========================================================================
// Capture loss kept over a disable
// ===========================================================================

// Channel 0 is triggered with an empty ring, and port 0 then presents a
// sample at every edge until the ring is full and 33 samples are dropped.
// The loss must still read after the channel is disabled, OVF until it is
// written with 1, and DROP until the next enable.
class ak_test_cap_disable extends ak_tb_test;

  localparam int PORT    = 0;
  localparam int BANK    = 0;
  localparam int RING    = 1024;
  localparam int DROPS   = 33;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task cap_write(bit [7:0] offset, bit [31:0] value);
    env.apb.poke(ak_tb_regs::cap_reg(0, offset), value);
    env.wait_cycles(16);
  endtask

  task cap_expect(bit [7:0] offset, bit [31:0] expected, string what);
    read_expect(ak_tb_regs::cap_reg(0, offset), expected, what);
  endtask

  virtual task body();
    bit        ok;
    bit [31:0] data;

    env.samples.group_of[PORT] = PORT;
    env.samples.period[PORT]   = 1;
    env.samples.enabled        = 0;
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    env.samples.port[PORT].gen_random(RING + DROPS);

    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    cap_write(ak_tb_regs::CAP_CFG, 32'h0000_0100 | 32'h1 << PORT);
    cap_write(ak_tb_regs::CAP_BANKS, 32'(BANK) << (4 * PORT));
    cap_write(ak_tb_regs::CAP_PRE, 32'h0);
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_CTRL), 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, ok);
    ak_tb_log::check(ok, "cap_disable: channel 0 not ARMED");
    if (!ok) return;
    cap_write(ak_tb_regs::CAP_TRIG, 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), 32'h7, 32'h4, 200, ok);
    ak_tb_log::check(ok, "cap_disable: channel 0 not TRIGGERED");
    if (!ok) return;

    // full ring and the drops
    env.samples.enabled = 1;
    while (env.samples.port[PORT].has_sample()) env.wait_cycles(64);
    env.wait_cycles(32);
    cap_expect(ak_tb_regs::CAP_DROP, 32'(DROPS), "cap_disable: CAP_DROP with the ring full");
    cap_expect(ak_tb_regs::CAP_STAT, 32'h104, "cap_disable: CAP_STAT with the ring full");
    cap_expect(ak_tb_regs::CAP_FILL, 32'(RING), "cap_disable: CAP_FILL with the ring full");

    // disable keeps the loss
    cap_write(ak_tb_regs::CAP_CTRL, 32'h0);
    cap_expect(ak_tb_regs::CAP_DROP, 32'(DROPS), "cap_disable: CAP_DROP after the disable");
    cap_expect(ak_tb_regs::CAP_STAT, 32'h100, "cap_disable: CAP_STAT after the disable");
    cap_expect(ak_tb_regs::CAP_WRIDX, 32'h0, "cap_disable: CAP_WRIDX after the disable");
    cap_expect(ak_tb_regs::CAP_REL, 32'h0, "cap_disable: CAP_REL after the disable");
    cap_expect(ak_tb_regs::CAP_FILL, 32'h0, "cap_disable: CAP_FILL after the disable");
    cap_expect(ak_tb_regs::CAP_TRIGIDX, 32'h0, "cap_disable: CAP_TRIGIDX after the disable");

    // OVF cleared by a write of 1, DROP kept
    cap_write(ak_tb_regs::CAP_STAT, 32'h100);
    cap_expect(ak_tb_regs::CAP_STAT, 32'h0, "cap_disable: CAP_STAT after OVF written with 1");
    cap_expect(ak_tb_regs::CAP_DROP, 32'(DROPS), "cap_disable: CAP_DROP after OVF written with 1");

    // the next enable resets DROP
    cap_write(ak_tb_regs::CAP_CTRL, 32'h1);
    cap_expect(ak_tb_regs::CAP_DROP, 32'h0, "cap_disable: CAP_DROP after the next enable");
    env.apb.peek(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), data);
    ak_tb_log::check(data[10:8] == 3'b000 && data[2:0] != 3'(0), $sformatf(
                     "cap_disable: CAP_STAT 0x%08h after the next enable", data));
  endtask

endclass

// ===========================================================================
// AGC levels of 29 bits
// ===========================================================================

// Both levels of both channels are written with bit 29 set, which the field
// of bits 28:0 drops. Noise whose window power lies between the kept and the
// written level must then step every mapped word down.
class ak_test_agc_level extends ak_tb_test;

  localparam bit [31:0] WRITTEN    = 32'h2000_1234;
  localparam bit [31:0] LEVEL      = 32'h0000_1234;
  localparam int        DELAY      = 4;
  localparam int        WINDOW     = 8;
  localparam int        NF_SHIFT   = 9;
  localparam int        STEP       = 2;
  localparam int        SETTLE     = 20;
  localparam int        COUNT      = 300;
  localparam int        SPREAD     = 200;
  localparam bit [31:0] GAIN_START = 32'h2020_2020;
  localparam bit [3:0]  MAP[2]     = '{4'b0101, 4'b1010};

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  function int noise_value();
    int sum = 0;
    for (int k = 0; k < 4; k++) sum += $urandom_range(2 * SPREAD) - SPREAD;
    return sum / 2;
  endfunction

  // Words of one channel's map after count samples of its port, and the
  // sample indexes at which they changed
  function void replica(int chan, int count, inout bit [31:0] words, output int changed_at[$],
                        output longint power_min);
    longint p[$];
    longint sum_p = 0;
    int     settle = 0;
    power_min = -1;
    changed_at.delete();
    for (int n = 0; n < count; n++) begin
      longint    di = n >= DELAY ? longint'($signed(env.samples.port[chan].taken_i[n - DELAY])) : 0;
      longint    dq = n >= DELAY ? longint'($signed(env.samples.port[chan].taken_q[n - DELAY])) : 0;
      bit [31:0] next = words;
      p.push_back(di * di + dq * dq);
      sum_p += p[n];
      if (n >= WINDOW) sum_p -= p[n - WINDOW];
      if (n >= DELAY + WINDOW && (power_min < 0 || sum_p < power_min)) power_min = sum_p;
      if (settle > 0) begin
        settle--;
        continue;
      end
      for (int k = 0; k < NUM_GAIN; k++) begin
        int word = int'(words[8*k+:6]);
        if (!MAP[chan][k]) continue;
        if (sum_p > longint'(LEVEL)) word = word > STEP ? word - STEP : 0;
        else if (sum_p < longint'(LEVEL)) word = word + STEP < 63 ? word + STEP : 63;
        next[8*k+:6] = 6'(word);
      end
      if (next != words) begin
        words  = next;
        settle = SETTLE;
        changed_at.push_back(n);
      end
    end
  endfunction

  virtual task body();
    bit          ok;
    bit [31:0]   words;
    int          changed_at[2][$];
    int          strobes;
    longint      power_min[2];
    int unsigned strobes_before;

    // both ports in one strobe group, so that sample n of each comes at one edge
    for (int chan = 0; chan < 2; chan++) begin
      env.samples.group_of[chan] = 0;
      env.samples.period[chan]   = env.cfg.sample_period;
    end
    env.samples.enabled = 0;
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    for (int chan = 0; chan < 2; chan++) begin
      env.samples.port[chan].clear();
      for (int n = 0; n < COUNT; n++) begin
        env.samples.port[chan].stim_i.push_back(12'(noise_value()));
        env.samples.port[chan].stim_q.push_back(12'(noise_value()));
      end
    end

    // levels written with bit 29 and read back
    for (int chan = 0; chan < 2; chan++) begin
      env.apb.poke(20'h2_09A4 + ADDR_W'(16 * chan), WRITTEN);
      env.apb.poke(20'h2_09A8 + ADDR_W'(16 * chan), WRITTEN);
      read_expect(20'h2_09A4 + ADDR_W'(16 * chan), LEVEL, $sformatf("agc_level: channel %0d AGC_HI", chan));
      read_expect(20'h2_09A8 + ADDR_W'(16 * chan), LEVEL, $sformatf("agc_level: channel %0d AGC_LO", chan));
    end

    // channel c on port c and ring bank c, detector decision off
    env.apb.poke(ak_tb_regs::GAIN, GAIN_START);
    for (int chan = 0; chan < 2; chan++) begin
      env.apb.poke(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_CFG), 32'h0000_0100 | 32'h1 << chan);
      env.apb.poke(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_BANKS), 32'(chan) << (4 * chan));
      env.apb.poke(ak_tb_regs::cap_reg(chan, 8'h30), 32'(chan) | (32'(DELAY) << 8) | (32'(WINDOW) << 16) |
                                                    (32'(NF_SHIFT) << 24));
      env.apb.poke(20'h2_09A0 + ADDR_W'(16 * chan), 32'h1 | (32'(MAP[chan]) << 4) | (32'(STEP) << 8) |
                                                  (32'(SETTLE) << 16));
    end
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    for (int chan = 0; chan < 2; chan++) begin
      env.apb.poke(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_CTRL), 32'h1);
      env.apb.poll(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, ok);
      ak_tb_log::check(ok, $sformatf("agc_level: channel %0d not ARMED", chan));
      if (!ok) return;
    end
    env.wait_cycles(16);
    strobes_before = env.gain_mon.strobes;
    env.samples.enabled = 1;
    while (env.samples.port[0].has_sample() || env.samples.port[1].has_sample()) env.wait_cycles(64);
    env.wait_cycles(64);

    // replica with the kept level
    words = GAIN_START;
    for (int chan = 0; chan < 2; chan++) begin
      replica(chan, env.samples.taken(chan), words, changed_at[chan], power_min[chan]);
      ak_tb_log::check(power_min[chan] > longint'(LEVEL) && power_min[chan] < longint'(WRITTEN),
                       $sformatf("agc_level: channel %0d smallest window power %0d outside the levels",
                                 chan, power_min[chan]));
    end
    strobes = 0;
    for (int n = 0; n < COUNT; n++) begin
      if (n inside {changed_at[0]} || n inside {changed_at[1]}) strobes++;
    end
    ak_tb_log::info($sformatf("agc_level: replica words 0x%08h after %0d and %0d changes, %0d strobes",
                              words, changed_at[0].size(), changed_at[1].size(), strobes));
    ak_tb_log::check(words[5:0] < GAIN_START[5:0] && words[13:8] < GAIN_START[13:8],
                     $sformatf("agc_level: replica words 0x%08h did not step down", words));
    read_expect(ak_tb_regs::GAIN, words, "agc_level: GAIN");
    ak_tb_log::check(env.gain_mon.strobes - strobes_before == strobes, $sformatf(
                     "agc_level: %0d gain strobes, replica %0d", env.gain_mon.strobes - strobes_before,
                     strobes));
  endtask

endclass

// ===========================================================================
// Gain word shared by both AGCs
// ===========================================================================

// Word 1 is mapped by both AGCs, word 0 by channel 0 alone, word 2 by
// channel 1 alone and word 3 by neither. With DELAY and WINDOW of 1 the
// power of sample n is that of sample n-1, so each sample's level picks the
// next step: LOW steps up, HIGH steps down and MID holds. The first block
// steps channel 1 alone, the second steps both at every edge, and the third
// steps channel 1 at every edge while GAIN is written. The port is held to
// the model at every edge outside a GAIN write, and GAIN after the traffic.
class ak_test_agc_shared_word extends ak_tb_test;

  typedef enum int {LOW, MID, HIGH} level_e;

  localparam int        HI_LEVEL   = 1000;
  localparam int        LO_LEVEL   = 100;
  localparam int        BLOCK      = 150;
  localparam int        COUNT      = 5 * BLOCK;
  localparam int        WRITES     = 12;
  localparam bit [31:0] GAIN_START = 32'h0520_2020;
  localparam bit [3:0]  MAP[2]     = '{4'b0011, 4'b0110};
  localparam int        STEP[2]    = '{1, 2};

  bit     writing;
  bit     stopped;
  int     compared;
  int     write_busy_left;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  function int level_value(level_e level);
    int magnitude;
    case (level)
      LOW:     magnitude = $urandom_range(3);
      MID:     magnitude = $urandom_range(12, 8);
      default: magnitude = $urandom_range(35, 25);
    endcase
    return $urandom_range(1) ? magnitude : -magnitude;
  endfunction

  // Levels in pairs of opposite steps, or of two holds, so that the words
  // stay away from 0 and 63
  function void pick_pair(bit hold_allowed, ref level_e levels[$]);
    int choice = $urandom_range(hold_allowed ? 2 : 1);
    case (choice)
      0:       begin levels.push_back(LOW); levels.push_back(HIGH); end
      1:       begin levels.push_back(HIGH); levels.push_back(LOW); end
      default: begin levels.push_back(MID); levels.push_back(MID); end
    endcase
  endfunction

  // Port words after the edge before this one, against the model's
  task compare_port();
    while (!stopped) begin
      @(env.gain_mon.vif.cb);
      if (!env.gain_mon.vif.cb.rst_n) continue;
      env.model.sync();
      if (writing || write_busy_left > 0) begin
        if (!writing) write_busy_left--;
        continue;
      end
      begin
        bit [31:0] seen = {2'b00, env.gain_mon.vif.cb.gain_word[3], 2'b00, env.gain_mon.vif.cb.gain_word[2],
                           2'b00, env.gain_mon.vif.cb.gain_word[1], 2'b00, env.gain_mon.vif.cb.gain_word[0]};
        bit [31:0] expected = env.model.gain(32'(env.model.last_time - 1));
        compared++;
        if (seen !== expected) begin
          ak_tb_log::check(0, $sformatf("agc_shared: edge %0d gain port 0x%08h, model 0x%08h",
                                        env.model.last_time - 1, seen, expected));
        end
      end
    end
  endtask

  virtual task body();
    bit        ok;
    bit [31:0] data;
    level_e    level[2][$];
    int        alone = 0;
    int        both = 0;

    ak_tb_log::check(env.model.active, "agc_shared: the test needs the reference model");
    if (!env.model.active) return;

    // both ports strobed at every edge
    for (int chan = 0; chan < 2; chan++) begin
      env.samples.group_of[chan] = 0;
      env.samples.period[chan]   = 1;
    end
    env.samples.enabled = 0;
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);

    // stimulus blocks
    for (int n = 0; n < COUNT; n += 2) begin
      if (n < BLOCK) begin
        level[0].push_back(MID);
        level[0].push_back(MID);
      end else begin
        pick_pair(n >= 2 * BLOCK, level[0]);
      end
      pick_pair(0, level[1]);
    end
    for (int n = 1; n < COUNT; n++) begin
      if (level[1][n-1] != MID) begin
        if (level[0][n-1] == MID) alone++;
        else both++;
      end
    end
    for (int chan = 0; chan < 2; chan++) begin
      env.samples.port[chan].clear();
      for (int n = 0; n < COUNT; n++) begin
        env.samples.port[chan].stim_i.push_back(12'(level_value(level[chan][n])));
        env.samples.port[chan].stim_q.push_back(12'(level_value(level[chan][n])));
      end
    end

    // channel c on port c and ring bank c, detector decision off, no settling
    env.apb.poke(ak_tb_regs::GAIN, GAIN_START);
    for (int chan = 0; chan < 2; chan++) begin
      env.apb.poke(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_CFG), 32'h0000_0100 | 32'h1 << chan);
      env.apb.poke(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_BANKS), 32'(chan) << (4 * chan));
      env.apb.poke(ak_tb_regs::cap_reg(chan, 8'h30), 32'(chan) | (32'(1) << 8) | (32'(1) << 16));
      env.apb.poke(20'h2_09A4 + ADDR_W'(16 * chan), HI_LEVEL);
      env.apb.poke(20'h2_09A8 + ADDR_W'(16 * chan), LO_LEVEL);
      env.apb.poke(20'h2_09A0 + ADDR_W'(16 * chan), 32'h1 | (32'(MAP[chan]) << 4) | (32'(STEP[chan]) << 8));
    end
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    for (int chan = 0; chan < 2; chan++) begin
      env.apb.poke(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_CTRL), 32'h1);
      env.apb.poll(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, ok);
      ak_tb_log::check(ok, $sformatf("agc_shared: channel %0d not ARMED", chan));
      if (!ok) return;
    end
    env.wait_cycles(16);

    fork
      compare_port();
    join_none

    // GAIN writes in the third block, each taken at an edge of a channel 1 step
    env.samples.enabled = 1;
    while (env.samples.taken(0) < 2 * BLOCK + 10) env.wait_cycles(1);
    for (int k = 0; k < WRITES; k++) begin
      writing = 1;
      env.apb.poke(ak_tb_regs::GAIN, {2'b00, 6'($urandom_range(47, 16)), 2'b00, 6'($urandom_range(47, 16)),
                                      2'b00, 6'($urandom_range(47, 16)), 2'b00, 6'($urandom_range(47, 16))});
      writing = 0;
      write_busy_left = 2;
      env.wait_cycles(4);
    end
    ak_tb_log::check(env.samples.port[0].has_sample(), "agc_shared: GAIN writes ran past the third block");
    while (env.samples.port[0].has_sample() || env.samples.port[1].has_sample()) env.wait_cycles(16);
    env.wait_cycles(32);
    stopped = 1;

    ak_tb_log::info($sformatf("agc_shared: %0d edges with channel 1 stepping alone, %0d with both, %0d writes, %0d edges compared",
                              alone, both, WRITES, compared));
    ak_tb_log::check(compared > 2 * BLOCK + 32, $sformatf("agc_shared: %0d edges compared", compared));
    env.model.sync();
    read_expect(ak_tb_regs::GAIN, env.model.gain(32'(env.model.last_time)), "agc_shared: GAIN");
  endtask

endclass

// ===========================================================================
// Test names
// ===========================================================================

class ak_tb_regs_tests;

  static function ak_tb_test create(string name, ak_tb_env env);
    ak_test_slack_load  slack_load;
    ak_test_cap_disable cap_disable;
    ak_test_agc_level   agc_level;
    ak_test_agc_shared_word agc_shared_word;

    case (name)
      "slack_load":  begin slack_load = new(env); return slack_load; end
      "cap_disable": begin cap_disable = new(env); return cap_disable; end
      "agc_level":   begin agc_level = new(env); return agc_level; end
      "agc_shared_word": begin agc_shared_word = new(env); return agc_shared_word; end
      default:       return ak_tb_top_tests::create(name, env);
    endcase
  endfunction

endclass
