// =============================================================================
// ak_tb_tests_dfe.svh : detector tests on the workload framings
// =============================================================================

// One run of dv/tests/cases/tb/detect_stim.py: the OFDM framing on channel 0
// (ports 0 to 3, detector on port 0) or the narrowband framing on channel 1
// (port 4), with the detector settings, the regions and the firmware check
// taken from plan.txt. dv/tests/cases/fw/detect.c takes each detect, rejects
// it by aborting its group when the span behind the trigger holds no packet
// energy, and holds the ring of the last packet, which then overflows.
//
// Every fire of the design is held against a replica of the detector written
// from the unit document, and every replica fire against the plan: one in
// each packet, decoy and false-fire region, none in noise or in the short
// burst. Shadow runs of the replica show which setting decided a region:
// with a dwell of one the short burst fires, without hysteresis some packet
// is missed or fires twice, and without the gate the weak preamble fires.
class ak_test_dfe_framing extends ak_tb_test;

  localparam int RING     = 1024;
  localparam int PRE      = 100;
  localparam int FULL_PRE = 1000;

  localparam bit [ADDR_W-1:0] ACCEPTS     = 20'h1_1F40;
  localparam bit [ADDR_W-1:0] REJECTS     = 20'h1_1F44;
  localparam bit [ADDR_W-1:0] TRIGS       = 20'h1_1F48;
  localparam bit [ADDR_W-1:0] BUSY_COUNT  = 20'h1_1F80;
  localparam bit [ADDR_W-1:0] HOLD_AFTER  = 20'h1_1F84;
  localparam bit [ADDR_W-1:0] NARROWBAND  = 20'h1_1F88;
  localparam bit [ADDR_W-1:0] EARLY_REL   = 20'h1_1F8C;
  localparam bit [ADDR_W-1:0] CHANNEL_BOX = 20'h1_1F90;
  localparam bit [ADDR_W-1:0] BANK_MASK   = 20'h1_1F94;
  localparam bit [ADDR_W-1:0] CHECK_BANK  = 20'h1_1F98;
  localparam bit [ADDR_W-1:0] CHECK_FROM  = 20'h1_1F9C;
  localparam bit [ADDR_W-1:0] CHECK_WORDS = 20'h1_1FA0;
  localparam bit [ADDR_W-1:0] ENERGY_MIN  = 20'h1_1FA4;
  localparam bit [ADDR_W-1:0] ENERGIES    = 20'h1_1FA8;
  localparam bit [ADDR_W-1:0] DROPS       = 20'h1_1FC8;

  typedef struct {
    int delay;
    int window;
    int nf_shift;
    int th_hi;
    int th_lo;
    int gate;
    int dwell;
  } det_cfg_t;

  typedef struct {
    string kind;
    int    first;
    int    last;
  } region_t;

  // Plan
  string    framing;
  int       first_port;
  int       ports;
  det_cfg_t det;
  int       check_from;
  int       check_words;
  int       energy_min;
  region_t  regions[$];
  int       nf_read;

  int       channel;
  int       fires[$];

  // With +narrowband group 3 runs its longest task, a correlation of 1,008
  // lags on CMAC0, over and over, and every detect arrives with the ring
  // nearly full of history (FULL_PRE), which the packet task releases up to
  // the trigger at once
  bit       narrowband;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Plan and stimulus
  // ===========================================================================

  function bit read_plan(string path);
    int    fd;
    string line;
    string kind;
    int    values[4];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      ak_tb_log::error($sformatf("framing: no plan %s", path));
      return 0;
    end
    nf_read = -1;
    while ($fgets(line, fd)) begin
      void'($sscanf(line, "%s", kind));
      case (kind)
        "framing": void'($sscanf(line, "%s %s %d %d", kind, framing, first_port, ports));
        "config": void'($sscanf(line, "%s %d %d %d %d %d %d %d", kind, det.delay, det.window,
                                det.nf_shift, det.th_hi, det.th_lo, det.gate, det.dwell));
        "check": void'($sscanf(line, "%s %d %d %d", kind, check_from, check_words, energy_min));
        "nf_read": void'($sscanf(line, "%s %d", kind, nf_read));
        "packet", "decoy", "noise", "burst", "weak": begin
          region_t region;
          void'($sscanf(line, "%s %d %d", kind, values[0], values[1]));
          region.kind  = kind;
          region.first = values[0];
          region.last  = values[1];
          regions.push_back(region);
        end
        "": ;
        default: begin
          ak_tb_log::error($sformatf("framing: plan line not understood: %s", line));
          $fclose(fd);
          return 0;
        end
      endcase
    end
    $fclose(fd);
    ak_tb_log::check(ports > 0 && det.delay > 0 && check_words > 0, "framing: plan incomplete");
    return ports > 0 && det.delay > 0 && check_words > 0;
  endfunction

  function int count(string kind);
    int total = 0;
    foreach (regions[r]) total += regions[r].kind == kind;
    return total;
  endfunction

  // Samples from a region's start to the end of its preamble, and the
  // delay and window behind it, can hold its fire
  function int region_end(region_t region);
    if (region.kind == "noise" || region.kind == "burst") return region.last;
    return region.first + (framing == "ofdm" ? 256 : 128) + 32;
  endfunction

  // ===========================================================================
  // Detector replica (ak_dfe.rst section 8)
  // ===========================================================================

  static function longint abs64(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Fires over the first count samples taken; the noise floor is held from
  // sample hold_from on (negative: never). Returns the noise floor.
  function longint replica(det_cfg_t cfg, int count, int hold_from, output int found[$]);
    int     p_index = first_port;
    longint cr[$], ci[$], pw[$];
    longint sum_cr = 0, sum_ci = 0, sum_p = 0;
    longint nf = 0;
    int     state = 0;
    int     dwell_count = 0;
    found.delete();
    for (int n = 0; n < count; n++) begin
      longint xi = longint'($signed(env.samples.port[p_index].taken_i[n]));
      longint xq = longint'($signed(env.samples.port[p_index].taken_q[n]));
      longint di = n >= cfg.delay ? longint'($signed(env.samples.port[p_index].taken_i[n - cfg.delay])) : 0;
      longint dq = n >= cfg.delay ? longint'($signed(env.samples.port[p_index].taken_q[n - cfg.delay])) : 0;
      longint greater, lesser, metric;
      bit     hi, lo, gate;
      cr.push_back(xi * di + xq * dq);
      ci.push_back(xq * di - xi * dq);
      pw.push_back(di * di + dq * dq);
      sum_cr += cr[n];
      sum_ci += ci[n];
      sum_p  += pw[n];
      if (n >= cfg.window) begin
        sum_cr -= cr[n - cfg.window];
        sum_ci -= ci[n - cfg.window];
        sum_p  -= pw[n - cfg.window];
      end
      greater = abs64(sum_cr) > abs64(sum_ci) ? abs64(sum_cr) : abs64(sum_ci);
      lesser  = abs64(sum_cr) > abs64(sum_ci) ? abs64(sum_ci) : abs64(sum_cr);
      metric  = greater + lesser / 2;
      hi      = sum_p > 0 && 256 * metric >= cfg.th_hi * sum_p;
      lo      = sum_p > 0 && 256 * metric >= cfg.th_lo * sum_p;
      gate    = 16 * sum_p > cfg.gate * nf;
      if (hold_from < 0 || n < hold_from) nf = nf - (nf >> cfg.nf_shift) + (sum_p >> cfg.nf_shift);
      case (state)
        0: if (hi && gate) begin
          dwell_count = 1;
          state = 1;
        end
        1: if (lo && gate) dwell_count++;
        else begin
          state = 0;
          dwell_count = 0;
        end
        default: if (!lo) state = 0;
      endcase
      if (state == 1 && dwell_count >= (cfg.dwell > 0 ? cfg.dwell : 1)) begin
        found.push_back(n);
        state = 2;
        dwell_count = 0;
      end
    end
    return nf;
  endfunction

  function int fires_in(int found[$], int first, int last);
    int total = 0;
    foreach (found[k]) total += found[k] >= first && found[k] < last;
    return total;
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  task cap_write(bit [7:0] offset, bit [31:0] value);
    env.samples.pause();
    env.apb.poke(ak_tb_regs::cap_reg(channel, offset), value);
    env.wait_cycles(16);
    env.samples.resume();
  endtask

  task wait_played();
    while (env.samples.port[first_port].next < env.samples.port[first_port].stim_i.size()) begin
      env.wait_cycles(500);
    end
    env.wait_cycles(200);
    env.samples.pause();
    env.wait_cycles(16);
  endtask

  virtual task body();
    bit        ok;
    bit [31:0] data_word, banks, mask;
    bit [31:0] wr, fill, drop, stat, base, stat_det, nf;
    int        taken, hold_from, handled, last_trig;
    int        shift, last_k = -1;
    bit [31:0] drops_at[8];
    int        shadow[$];
    longint    expected_nf;
    det_cfg_t  other;

    if (!read_plan(env.cfg.path(env.cfg.stim_dir, "plan.txt"))) return;
    channel = framing == "ofdm" ? 0 : 1;
    for (int p = 0; p < ports; p++) begin
      int port_index = first_port + p;
      if (!env.samples.port[port_index].load_file(env.cfg.path(env.cfg.stim_dir,
                                                               $sformatf("port%0d.txt", port_index)))) begin
        ak_tb_log::error($sformatf("framing: no samples for port %0d", port_index));
        return;
      end
      env.samples.group_of[port_index] = first_port;
    end
    env.samples.period[first_port] = env.cfg.sample_period;
    env.samples.enabled = 0;
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);

    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "detect.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "detect.dtcm.hex"), ok);
    if (!ok) return;
    banks = 0;
    mask  = 0;
    for (int p = 0; p < ports; p++) begin
      int port_index = first_port + p;
      banks |= 32'(port_index) << (4 * port_index);
      mask  |= 32'h1 << port_index;
    end
    env.apb.poke(ACCEPTS, 32'h0);
    env.apb.poke(REJECTS, 32'h0);
    env.apb.poke(BUSY_COUNT, 32'h0);
    env.apb.poke(HOLD_AFTER, 32'(count("packet")));
    narrowband = $test$plusargs("narrowband");
    env.apb.poke(NARROWBAND, 32'(narrowband));
    env.apb.poke(EARLY_REL, 32'(narrowband));
    if (narrowband) begin
      for (int bank = 8; bank <= 9; bank++) begin
        for (int n = 0; n < RING; n++) env.apb.poke(ak_tb_regs::bank_word(bank, n), $urandom);
      end
    end
    env.apb.poke(CHANNEL_BOX, 32'(channel));
    env.apb.poke(BANK_MASK, mask);
    env.apb.poke(CHECK_BANK, 32'(first_port));
    env.apb.poke(CHECK_FROM, 32'(check_from));
    env.apb.poke(CHECK_WORDS, 32'(check_words));
    env.apb.poke(ENERGY_MIN, 32'(energy_min));
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, (32'h1 << IRQ_OVERFLOW) | (32'h1 << IRQ_FAULT));
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    env.apb.poke(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_WAKE), 32'h1 << (channel ? EV_DETECT1 : EV_DETECT0));
    env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, 1);
    env.apb.boot_ctx(1, 32'(ITCM_BASE), FW_STACK - 32'h100, 3);

    cap_write(ak_tb_regs::CAP_CFG, 32'h0000_0100 | mask);
    cap_write(ak_tb_regs::CAP_BANKS, banks);
    cap_write(ak_tb_regs::CAP_PRE, 32'(narrowband ? FULL_PRE : PRE));
    cap_write(ak_tb_regs::CAP_WMARK, 32'h0);
    cap_write(8'h30, 32'(first_port) | 32'h10 | (32'(det.delay % 32) << 8) | (32'(det.window % 32) << 16) |
                     (32'(det.nf_shift) << 24));
    cap_write(8'h34, 32'(det.th_hi) | (32'(det.th_lo) << 8) | (32'(det.gate) << 16) | (32'(det.dwell) << 24));
    env.apb.poke(ak_tb_regs::cap_reg(channel, ak_tb_regs::CAP_CTRL), 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(channel, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, ok);
    ak_tb_log::check(ok, $sformatf("framing: channel %0d not ARMED", channel));
    if (!ok) return;
    env.wait_cycles(16);
    env.samples.enabled = 1;

    // Noise floor before the first fire, where the estimate was never held
    if (nf_read >= 0) begin
      while (env.samples.port[first_port].next < nf_read) env.wait_cycles(20);
      env.samples.pause();
      env.wait_cycles(16);
      taken = env.samples.taken(first_port);
      expected_nf = replica(det, taken, -1, shadow);
      env.apb.peek(ak_tb_regs::cap_reg(channel, 8'h38), nf);
      ak_tb_log::check(longint'(nf) == expected_nf && shadow.size() == 0, $sformatf(
                       "framing: DET_NF %0d after %0d samples, replica %0d with %0d fires", nf, taken,
                       expected_nf, shadow.size()));
      env.samples.resume();
    end

    wait_played();
    taken = env.samples.taken(first_port);

    // With the gate closed the estimate matters: it is held from the trigger
    // of the only packet, whose ring the firmware keeps
    void'(replica(det, taken, -1, fires));
    hold_from = -1;
    if (det.gate != 0 && fires.size() > 0) begin
      env.apb.peek(ak_tb_regs::cap_reg(channel, ak_tb_regs::CAP_TRIGIDX), data_word);
      hold_from = int'(data_word[15:0]);
      expected_nf = replica(det, taken, hold_from, fires);
    end
    ak_tb_log::info($sformatf("framing: %s, %0d samples, replica fires at %p", framing, taken, fires));

    // Fires against the design and the plan
    env.apb.peek(ak_tb_regs::cap_reg(channel, 8'h3C), stat_det);
    ak_tb_log::check(int'(stat_det[31:16]) == fires.size(), $sformatf(
                     "framing: DET_STAT 0x%08h, replica %0d fires", stat_det, fires.size()));
    begin
      int placed = 0;
      foreach (regions[r]) begin
        int hits = fires_in(fires, regions[r].first, region_end(regions[r]));
        bit want = regions[r].kind == "packet" || regions[r].kind == "decoy" || regions[r].kind == "noise";
        placed += hits;
        ak_tb_log::check(hits == int'(want), $sformatf("framing: %0d replica fires in %s %0d to %0d",
                                                         hits, regions[r].kind, regions[r].first,
                                                         regions[r].last));
      end
      ak_tb_log::check(placed == fires.size(), $sformatf(
                       "framing: %0d of %0d replica fires outside every planned region",
                       fires.size() - placed, fires.size()));
    end

    // What decided each region
    foreach (regions[r]) begin
      other = det;
      if (regions[r].kind == "burst") begin
        other.dwell = 1;
        void'(replica(other, taken, -1, shadow));
        ak_tb_log::check(fires_in(shadow, regions[r].first, regions[r].last + det.delay) > 0,
                         "framing: the short burst does not fire with a dwell of one");
      end
      if (regions[r].kind == "weak") begin
        other.gate = 0;
        void'(replica(other, taken, -1, shadow));
        ak_tb_log::check(fires_in(shadow, regions[r].first, regions[r].last) > 0,
                         "framing: the weak preamble does not fire with the gate open");
      end
    end
    if (count("burst") > 0) begin
      int differ = 0;
      other = det;
      other.th_lo = det.th_hi;
      void'(replica(other, taken, -1, shadow));
      foreach (regions[r]) begin
        if (regions[r].kind == "packet") begin
          differ += fires_in(shadow, regions[r].first, regions[r].last) != 1;
        end
      end
      ak_tb_log::check(differ > 0, "framing: every packet fires once without hysteresis as well");
    end

    // Firmware: every fire handled in order, packets kept, the rest aborted.
    // Ring indexes run behind sample numbers by the samples dropped before,
    // which the program reads once the ring has room again (a held trigger
    // applied into a full ring drops until the release).
    handled = count("packet") + count("decoy") + count("noise");
    for (int k = 0; k < fires.size() && k < 8; k++) begin
      bit [31:0] energy;
      env.apb.peek(TRIGS + ADDR_W'(4 * k), data_word);
      env.apb.peek(ENERGIES + ADDR_W'(4 * k), energy);
      env.apb.peek(DROPS + ADDR_W'(4 * k), drops_at[k]);
      ak_tb_log::info($sformatf("framing: detect %0d trigger %0d energy %0d, %0d dropped by its check", k,
                                data_word, energy, drops_at[k]));
      shift = k == 0 ? 0 : int'(drops_at[k - 1]);
      ak_tb_log::check(int'(data_word) > fires[k] - shift && int'(data_word) <= fires[k] - shift + 3,
                       $sformatf("framing: trigger %0d at index %0d, replica fired at sample %0d with %0d dropped before",
                                 k, data_word, fires[k], shift));
      last_trig = int'(data_word);
      last_k    = k;
    end
    // The held ring is matched from BASE with one shift, so no sample may
    // have dropped between the last trigger and its check
    ak_tb_log::check(last_k < 1 || drops_at[last_k] == drops_at[last_k - 1], $sformatf(
                     "framing: %0d samples dropped inside the last packet's span, its ring cannot be matched",
                     last_k < 1 ? 0 : drops_at[last_k] - drops_at[last_k - 1]));
    shift = last_k < 0 ? 0 : int'(drops_at[last_k]);
    read_expect(ACCEPTS, 32'(count("packet")), "framing: packets accepted");
    read_expect(REJECTS, 32'(count("decoy") + count("noise")), "framing: false detects rejected");
    read_expect(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), 32'(count("decoy") + count("noise")),
                "framing: group 1 aborts");
    read_expect(ak_tb_regs::grp_reg(3, ak_tb_regs::GRP_ABORTS), 32'h0, "framing: group 3 aborts");
    env.apb.peek(BUSY_COUNT, data_word);
    ak_tb_log::check(data_word >= (narrowband ? 2 : 100), $sformatf(
                     "framing: group 3 counted only %0d turns", data_word));
    read_expect(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_MISSES), 32'h0, "framing: group 1 misses");

    // Noise floor at the end, held since the packet's trigger
    if (hold_from >= 0) begin
      int late[$];
      longint later_nf;
      env.apb.peek(ak_tb_regs::cap_reg(channel, 8'h38), nf);
      later_nf = replica(det, taken, hold_from + 1, late);
      ak_tb_log::check(longint'(nf) == expected_nf || longint'(nf) == later_nf, $sformatf(
                       "framing: DET_NF %0d at the end, replica %0d held from the trigger sample %0d, %0d from the next",
                       nf, expected_nf, hold_from, later_nf));
      if (longint'(nf) != expected_nf && longint'(nf) == later_nf) begin
        ak_tb_log::info("framing: DET_NF held from the sample after the trigger sample");
      end
    end

    // The held packet ran the ring full: every sample written or counted
    env.apb.peek(ak_tb_regs::cap_reg(channel, ak_tb_regs::CAP_WRIDX), wr);
    env.apb.peek(ak_tb_regs::cap_reg(channel, ak_tb_regs::CAP_FILL), fill);
    env.apb.peek(ak_tb_regs::cap_reg(channel, ak_tb_regs::CAP_DROP), drop);
    env.apb.peek(ak_tb_regs::cap_reg(channel, ak_tb_regs::CAP_STAT), stat);
    env.apb.peek(ak_tb_regs::cap_reg(channel, ak_tb_regs::CAP_REL), base);
    ak_tb_log::info($sformatf("framing: WR %0d FILL %0d DROP %0d STAT 0x%03h BASE %0d", wr, fill, drop, stat,
                              base));
    ak_tb_log::check(int'(wr[15:0]) + int'(drop) == taken, $sformatf(
                     "framing: %0d written and %0d dropped of %0d samples taken", wr[15:0], drop, taken));
    ak_tb_log::check(fill == RING && drop > 0 && stat[8] && stat[2:0] == 3'd4, $sformatf(
                     "framing: FILL %0d, DROP %0d, CAP_STAT 0x%03h after the held packet", fill, drop, stat));
    ak_tb_log::check(base[15:0] == 16'(last_trig - (narrowband ? 0 : PRE)), $sformatf(
                     "framing: BASE %0d, expected the last trigger %0d less %0d of history", base[15:0],
                     last_trig, narrowband ? 0 : PRE));
    for (int p = 0; p < ports; p++) begin
      int port_index = first_port + p;
      int bad = 0;
      for (int n = 0; n < RING; n++) begin
        int index = int'(base[15:0]) + n;
        bit [31:0] expected = {env.samples.port[port_index].taken_q[index + shift], 4'h0,
                               env.samples.port[port_index].taken_i[index + shift], 4'h0};
        env.apb.peek(ak_tb_regs::bank_word(port_index, index % RING), data_word);
        bad += data_word != expected;
      end
      ak_tb_log::check(bad == 0, $sformatf("framing: port %0d, %0d ring words differ from the samples taken",
                                           port_index, bad));
    end
    irq_checks(count("decoy") + count("noise") > 0);
    env.samples.resume();
  endtask

  // FAULT is set by the rejecting aborts (an abort of the context's own
  // group) and OVERFLOW by the held ring. o_irq follows status and enable
  // while each is cleared in turn.
  task irq_checks(bit rejected);
    bit [31:0] status;
    bit [31:0] both = (32'h1 << IRQ_FAULT) | (32'h1 << IRQ_OVERFLOW);
    env.apb.peek(ak_tb_regs::IRQ_STATUS, status);
    ak_tb_log::check(status[IRQ_OVERFLOW] && status[IRQ_FAULT] == rejected && env.trc_vif.irq === 1'b1,
                     $sformatf("framing: IRQ_STATUS 0x%08h, o_irq %b after the overflow%s", status,
                               env.trc_vif.irq, rejected ? " and the rejects" : ""));
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, 32'h1 << IRQ_FAULT);
    env.wait_cycles(2);
    ak_tb_log::check(env.trc_vif.irq === rejected, $sformatf(
                     "framing: o_irq %b with FAULT alone enabled", env.trc_vif.irq));
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h1 << IRQ_FAULT);
    env.wait_cycles(2);
    env.apb.peek(ak_tb_regs::IRQ_STATUS, status);
    ak_tb_log::check(!status[IRQ_FAULT] && status[IRQ_OVERFLOW] && env.trc_vif.irq === 1'b0, $sformatf(
                     "framing: IRQ_STATUS 0x%08h, o_irq %b after clearing FAULT", status, env.trc_vif.irq));
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, both);
    env.wait_cycles(2);
    ak_tb_log::check(env.trc_vif.irq === 1'b1, "framing: o_irq low with OVERFLOW set and enabled");
    env.apb.poke(ak_tb_regs::IRQ_STATUS, both);
    env.wait_cycles(2);
    env.apb.peek(ak_tb_regs::IRQ_STATUS, status);
    ak_tb_log::check((status & both) == 0 && env.trc_vif.irq === 1'b0, $sformatf(
                     "framing: IRQ_STATUS 0x%08h, o_irq %b after clearing both", status, env.trc_vif.irq));
  endtask

endclass

// ===========================================================================
// Controller stores to CAP_TRIG
// ===========================================================================

// dv/tests/cases/fw/cap_trig.c on context 0 (group 1) triggers channel 0 and
// sets search points with stores to CAP_TRIG, while port 0 presents a sample
// at every edge, and gives the ring back after each round. The model checks
// the trigger index and history base that the program loads, so every store
// must act at the edge that took it, five cycles before its retire record
// (ak_cfg.rst 3.2). The host holds the logged indexes to CAP_PRE.
class ak_test_cap_trig extends ak_tb_test;

  localparam int              PORT   = 0;
  localparam int              BANK   = 0;
  localparam int              PRE    = 40;
  localparam int              ROUNDS = 6;
  localparam bit [ADDR_W-1:0] LOG    = 20'h1_1F40;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task cap_write(bit [7:0] offset, bit [31:0] value);
    env.samples.pause();
    env.apb.poke(ak_tb_regs::cap_reg(0, offset), value);
    env.wait_cycles(16);
    env.samples.resume();
  endtask

  virtual task body();
    bit        ok;
    bit [31:0] trig;
    bit [31:0] base;
    bit [31:0] previous = 0;

    env.samples.group_of[PORT] = PORT;
    env.samples.period[PORT]   = 1;
    env.samples.enabled        = 0;
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    env.samples.port[PORT].clear();
    env.samples.port[PORT].gen_random(100_000);

    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "cap_trig.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "cap_trig.dtcm.hex"), ok);
    if (!ok) return;
    for (int n = 0; n < 3 * ROUNDS; n++) env.apb.poke(LOG + ADDR_W'(4 * n), 32'h0);
    env.apb.poke(MBOX_STATE, ST_BOOT);
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    cap_write(ak_tb_regs::CAP_CFG, 32'h0000_0100 | 32'h1 << PORT);
    cap_write(ak_tb_regs::CAP_BANKS, 32'(BANK) << (4 * PORT));
    cap_write(ak_tb_regs::CAP_PRE, 32'(PRE));
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_CTRL), 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, ok);
    ak_tb_log::check(ok, "cap_trig: channel 0 not ARMED");
    if (!ok) return;
    env.wait_cycles(16);
    env.samples.enabled = 1;
    env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, 1);
    wait_state(ST_DONE, 4000, ok);
    if (!ok) return;

    for (int round = 0; round < ROUNDS; round++) begin
      env.apb.peek(LOG + ADDR_W'(12 * round), trig);
      env.apb.peek(LOG + ADDR_W'(12 * round + 4), base);
      ak_tb_log::check(base == ((trig - PRE) & 32'hFFFF) && (round == 0 || trig > previous), $sformatf(
                       "cap_trig: round %0d trigger index %0d, base %0d, previous trigger %0d", round, trig,
                       base, previous));
      previous = trig;
    end
    ak_tb_log::info($sformatf("cap_trig: %0d rounds, last trigger index %0d", ROUNDS, previous));
  endtask

endclass
