// =============================================================================
// ak_tb_tests_fw.svh : firmware, FFT and capture tests, test names
// =============================================================================

// ===========================================================================
// Firmware
// ===========================================================================

// Self-checking scalar program, compared commit by commit with the model
class ak_test_fw_scalar extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit reached;

    env.reset(4);
    env.sb.set_live(RGN_DTCM, 1);
    boot_program("fw_scalar");
    wait_state(ST_DONE, 400, reached);
    read_expect(MBOX_SIG, 32'h5ca1_ab1e, "fw_scalar: signature");
    ak_tb_log::check(env.retire_mon.total() > 100,
                     $sformatf("fw_scalar: %0d instructions in the retire trace",
                               env.retire_mon.total()));
    if (env.sb.need_model("commit-by-commit comparison")) begin
      ak_tb_log::check(env.sb.retire_checked == env.retire_mon.total(),
                       $sformatf("fw_scalar: %0d of %0d commits compared", env.sb.retire_checked,
                                 env.retire_mon.total()));
    end
  endtask

endclass

// Random programs of dv/scripts/rand_program.py on +contexts contexts, each
// in its own group, passing a token with post and wait. Every commit and
// each context's DTCM area are compared with the model.
class ak_test_fw_random extends ak_tb_test;

  localparam bit [ADDR_W-1:0] DATA_BASE   = 20'h1_0000;
  localparam int              DATA_STRIDE = 32'h200;
  localparam int              CODE_STRIDE = 32'h800;

  // A context writes a 128-byte buffer and then its 24 working registers
  localparam int              DATA_WORDS  = 32 + 24;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int        contexts = 2;
    bit        ok;
    bit        reached;
    bit [31:0] data;

    void'($value$plusargs("contexts=%d", contexts));
    env.reset(4);
    env.sb.set_live(RGN_DTCM, 1);
    env.apb.load_image(env.cfg.path(env.cfg.out_dir, "rand.itcm.hex"), "", ok);
    if (!ok) return;
    env.apb.poke(MBOX_STATE, ST_BOOT);

    // The last context starts first, so that no post reaches a context
    // before its START clears its pending events
    for (int ctx = contexts - 1; ctx >= 0; ctx--) begin
      env.apb.poke(DATA_BASE + ADDR_W'(ctx * DATA_STRIDE + DATA_STRIDE - 4), 32'h0);
      env.apb.boot_ctx(ctx, 32'(ctx * CODE_STRIDE), FW_STACK - 32'(ctx * 32'h100), ctx + 1);
    end
    wait_state(ST_DONE, 3000, reached);
    for (int ctx = 0; ctx < contexts; ctx++) begin
      bit [ADDR_W-1:0] flag = DATA_BASE + ADDR_W'(ctx * DATA_STRIDE + DATA_STRIDE - 4);
      env.apb.poll(flag, 32'hffff_ffff, 32'h1, 100, reached);
      ak_tb_log::check(reached, $sformatf("fw_random: context %0d did not finish", ctx));
    end

    ak_tb_log::check(env.retire_mon.total() > 0, "fw_random: retire trace is empty");
    if (!env.sb.need_model("commit-by-commit comparison")) return;
    ak_tb_log::check(env.sb.retire_checked == env.retire_mon.total(),
                     $sformatf("fw_random: %0d of %0d commits compared", env.sb.retire_checked,
                               env.retire_mon.total()));
    for (int ctx = 0; ctx < contexts; ctx++) begin
      for (int n = 0; n < DATA_WORDS; n++) begin
        bit [ADDR_W-1:0] addr = DATA_BASE + ADDR_W'(ctx * DATA_STRIDE + 4 * n);
        env.apb.peek(addr, data);
        ak_tb_log::check(data == env.model.read_word(addr), $sformatf(
                         "fw_random: DTCM 0x%05h is 0x%08h, model 0x%08h", addr, data,
                         env.model.read_word(addr)));
      end
    end
  endtask

endclass

// Transforms a 256-point block with the FFT on CMAC0. The block is either
// captured on port 0 by software trigger (fft_capture) or written over APB
// from the stimulus file (fft_bank). A captured block is checked against the
// samples driven, the output against the model bit for bit, and the dumps go
// to NumPy.
class ak_test_fft_capture extends ak_tb_test;

  localparam int N         = 256;
  localparam int RING_BANK = 0;
  localparam int DATA_BANK = 2;
  localparam int FILE_SKIP = 512;

  bit        reset_in_job;
  bit        from_apb;
  bit        abort_waiting;
  int        bank;
  bit [31:0] block[N];

  function new(ak_tb_env env, bit reset_in_job = 0, bit from_apb = 0);
    super.new(env);
    this.reset_in_job = reset_in_job;
    this.from_apb     = from_apb;
    this.bank         = from_apb ? DATA_BANK : RING_BANK;
  endfunction

  function bit [31:0] sample_word(int p, int n);
    bit [11:0] i_value = env.samples.port[p].taken_i[n];
    bit [11:0] q_value = env.samples.port[p].taken_q[n];
    return {q_value, 4'h0, i_value, 4'h0};
  endfunction

  // The block must be a run of consecutive samples taken at the port
  function void check_block();
    int taken = env.samples.taken(0);
    int found = -1;
    for (int k = 0; k + N <= taken && found < 0; k++) begin
      bit same = 1;
      for (int n = 0; n < N && same; n++) same = block[n] == sample_word(0, k + n);
      if (same) found = k;
    end
    ak_tb_log::check(found >= 0, $sformatf(
                     "capture: block is not %0d consecutive samples of the %0d taken at port 0",
                     N, taken));
    if (found >= 0) ak_tb_log::info($sformatf("capture: block is port 0 samples %0d to %0d", found,
                                              found + N - 1));
  endfunction

  task dump(string name, bit [31:0] words[N]);
    int fd = $fopen(env.cfg.path(env.cfg.out_dir, name), "w");
    if (fd == 0) begin
      ak_tb_log::error($sformatf("cannot write %s in %s", name, env.cfg.out_dir));
      return;
    end
    for (int n = 0; n < N; n++) $fdisplay(fd, "%08h", words[n]);
    $fclose(fd);
  endtask

  // Configures channel 0 and triggers it. Samples are held around every
  // capture register write, so that the model, which applies the write when
  // APB completes, and the design, which applies it a few cycles later, put
  // the same samples on each side of it.
  task capture_register(bit [7:0] offset, bit [31:0] value);
    env.samples.pause();
    env.apb.poke(ak_tb_regs::cap_reg(0, offset), value);
    env.wait_cycles(16);
    env.samples.resume();
  endtask

  task start_capture(output bit armed);
    bit [31:0] data;
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    capture_register(ak_tb_regs::CAP_CFG, 32'h0000_0101);
    capture_register(ak_tb_regs::CAP_BANKS, 32'(RING_BANK));
    capture_register(ak_tb_regs::CAP_PRE, 32'h0);
    capture_register(ak_tb_regs::CAP_WMARK, 32'(2 * N));

    // No sample may reach the channel until it is ARMED
    env.samples.pause();
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_CTRL), 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, armed);
    env.wait_cycles(16);
    env.samples.resume();
    if (!armed) begin
      env.apb.peek(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), data);
      ak_tb_log::error($sformatf("capture: channel 0 not ARMED, CAP_STAT 0x%08h", data));
      return;
    end

    // Some history, then the software trigger
    env.wait_cycles(100 * env.cfg.sample_period);
    capture_register(ak_tb_regs::CAP_TRIG, 32'h1);
  endtask

  // Aborts group 1 by GRP_CMD while its context waits for SW, checks the
  // abort's effects, and wakes the restarted context with SW (its CTX_WAKE
  // mask). Banks keep their contents, so the program finds its block again.
  task abort_and_restart(output bit ready);
    bit [31:0] data;

    ready = 0;
    // The model applies the abort when APB completes, the design within 64
    // cycles of the request, so nothing of the group is read before that
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_CMD), 32'h4);
    env.wait_cycles(64);
    read_expect(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), 32'h1, "abort: GRP_ABORTS");
    env.apb.peek(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_STATUS), data);
    ak_tb_log::check(data[18:16] == 3'(AC_SW) && !data[1], $sformatf(
                     "abort: GRP_STATUS 0x%08h, expected cause SW and no abort running", data));
    env.apb.peek(ak_tb_regs::IRQ_STATUS, data);
    ak_tb_log::check(data[IRQ_ABORT], $sformatf("abort: IRQ_STATUS 0x%08h without ABORT", data));
    env.apb.peek(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_STATUS), data);
    ak_tb_log::check(data[2:0] == 3'(CS_WAITING), $sformatf(
                     "abort: context 0 CTX_STATUS 0x%08h, expected WAITING", data));
    for (int b = DATA_BANK; b <= DATA_BANK + 1; b++) begin
      env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * b), data);
      ak_tb_log::check(data[6:5] == 2'(OWN_FREE) && data[14:13] == 2'(OWN_FREE), $sformatf(
                       "abort: BANK_STAT of bank %0d is 0x%08h, expected FREE", b, data));
    end
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h1 << IRQ_ABORT);

    // The restarted program claims its banks again and reports READY
    env.apb.poke(MBOX_STATE, ST_BOOT);
    env.apb.poke(ak_tb_regs::POST, 32'h1);
    for (int n = 0; n < 500 && !ready; n++) begin
      env.apb.peek(MBOX_STATE, data);
      ready = data != ST_BOOT;
      env.wait_cycles(16);
    end
    ak_tb_log::check(ready, "abort: restarted program did not reach READY");
  endtask

  task run_once(output bit finished);
    bit        reached;
    bit        armed;
    bit [31:0] start;
    bit [31:0] status;
    bit [31:0] result0;
    bit [31:0] result1;
    bit [31:0] drops;
    bit [31:0] data;
    bit [31:0] output_block[N];
    int        fd;
    apb_status_e apb_status;

    finished = 0;
    if (from_apb) begin
      if (abort_waiting) env.apb.poke(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_WAKE), 32'h80);
      boot_program("fft_bank");
      wait_state(ST_READY, 500, reached);
      if (!reached) return;
      start = 0;
      for (int n = 0; n < N; n++) begin
        bit [11:0] i_value = env.samples.port[0].stim_i[FILE_SKIP + n];
        bit [11:0] q_value = env.samples.port[0].stim_q[FILE_SKIP + n];
        block[n] = {q_value, 4'h0, i_value, 4'h0};
        env.apb.poke(ak_tb_regs::bank_word(bank, n), block[n]);
      end
      dump("fft_in.hex", block);
      if (abort_waiting) begin
        abort_and_restart(reached);
        if (!reached) return;
      end
    end else begin
      boot_program("fft_capture");
      start_capture(armed);
      if (!armed) return;
      wait_state(ST_READY, 2000, reached);
      if (!reached) return;

      // Input block
      env.apb.peek(MBOX_START, start);
      for (int n = 0; n < N; n++) env.apb.peek(ak_tb_regs::bank_word(bank, start + n), block[n]);
      check_block();
      dump("fft_in.hex", block);
      if (env.model.active) begin
        int mismatches = 0;
        for (int n = 0; n < N; n++) begin
          if (env.model.read_word(ak_tb_regs::bank_word(bank, start + n)) != block[n]) begin
            mismatches++;
          end
        end
        ak_tb_log::check(mismatches == 0, $sformatf(
                         "capture: %0d of %0d words of the block differ from the model",
                         mismatches, N));
      end
    end

    env.apb.poke(ak_tb_regs::POST, 32'h1);
    if (reset_in_job) begin
      env.wait_cycles(60 + $urandom_range(300));
      env.apb.peek(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_JOBS), data);
      ak_tb_log::info($sformatf("reset: CTX_JOBS 0x%08h when reset is asserted", data));
      env.assert_reset();
      env.wait_cycles(1 + $urandom_range(8));
      env.release_reset();
      env.apb.read(ak_tb_regs::ID, data, apb_status, 0);
      ak_tb_log::check(apb_status == APB_OKAY && data == ak_tb_regs::ID_VALUE, $sformatf(
                       "reset: first-cycle read of ID returned 0x%08h (%s)", data,
                       apb_status.name()));
      env.wait_cycles(50);
      return;
    end

    wait_state(ST_DONE, 2000, reached);
    if (!reached) return;
    env.apb.peek(MBOX_STATUS, status);
    env.apb.peek(MBOX_RES0, result0);
    env.apb.peek(MBOX_RES1, result1);
    env.apb.peek(MBOX_DROP, drops);
    ak_tb_log::check(status[31] && status[2:0] == 3'(UNIT_CMAC0) && status[5:4] == 2'(CST_DONE),
                     $sformatf("fft: status word 0x%08h, expected valid, CMAC0, done", status));
    ak_tb_log::check(result1[20] == 1'b0, $sformatf("fft: output bank flag set in 0x%08h", result1));
    ak_tb_log::check(result1[15:0] == 16'h0, $sformatf("fft: %0d saturations", result1[15:0]));

    for (int n = 0; n < N; n++) begin
      env.apb.peek(ak_tb_regs::bank_word(bank, start + n), output_block[n]);
    end
    dump("fft_out.hex", output_block);
    fd = $fopen(env.cfg.path(env.cfg.out_dir, "fft_result.txt"), "w");
    if (fd != 0) begin
      $fdisplay(fd, "status %08h", status);
      $fdisplay(fd, "exponent %0d", $signed(result0));
      $fdisplay(fd, "result1 %08h", result1);
      $fdisplay(fd, "drops %0d", drops);
      $fclose(fd);
    end

    if (env.sb.need_model("FFT bank comparison")) begin
      int mismatches = 0;
      for (int n = 0; n < N; n++) begin
        bit [31:0] expected = env.model.read_word(ak_tb_regs::bank_word(bank, start + n));
        if (expected != output_block[n]) begin
          if (mismatches < 8) ak_tb_log::info($sformatf(
              "fft: bank %0d word %0d is 0x%08h, model 0x%08h", bank, start + n,
              output_block[n], expected));
          mismatches++;
        end
      end
      ak_tb_log::check(mismatches == 0, $sformatf("fft: %0d of %0d output words differ from the model",
                                                  mismatches, N));
    end
    finished = 1;
  endtask

  virtual task body();
    bit finished;
    string path = env.cfg.path(env.cfg.stim_dir, "port0.txt");

    if (!env.samples.port[0].load_file(path) ||
        env.samples.port[0].stim_i.size() < FILE_SKIP + N) begin
      ak_tb_log::error($sformatf("fft: stimulus %s missing or shorter than %0d samples", path,
                                 FILE_SKIP + N));
      return;
    end
    env.samples.port[0].wrap = 1;
    env.samples.period[0] = env.cfg.sample_period;
    env.samples.enabled = !from_apb;
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    if (reset_in_job) begin
      run_once(finished);
      reset_in_job = 0;
    end
    run_once(finished);
    ak_tb_log::check(finished, "fft: program did not finish");
  endtask

endclass

// Four antennas on channel 0 (ports 0 to 3 into banks 0 to 3, 40 Msps) and
// a narrowband port on channel 1 (port 4 into bank 4, 2 Msps), both triggered
// from APB. Every ring word is matched to the samples driven, the antennas of
// channel 0 to one strobe each, and channel 0 runs into overflow so that the
// drop count must account for every sample not written.
class ak_test_capture_rings extends ak_tb_test;

  localparam int RING       = 1024;
  localparam int NARROW     = 180;
  localparam int EXTRA      = 150;
  localparam int HISTORY    = 37;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task cap_write(int chan, bit [7:0] offset, bit [31:0] value);
    env.samples.pause();
    env.apb.poke(ak_tb_regs::cap_reg(chan, offset), value);
    env.wait_cycles(16);
    env.samples.resume();
  endtask

  task cap_read(int chan, bit [7:0] offset, output bit [31:0] value);
    env.apb.peek(ak_tb_regs::cap_reg(chan, offset), value);
  endtask

  function bit [31:0] sample_word(int p, int n);
    return {env.samples.port[p].taken_q[n], 4'h0, env.samples.port[p].taken_i[n], 4'h0};
  endfunction

  // Reads the ring of port p from index base for count samples and returns
  // the position of that run among the samples taken at the port, or -1
  task match_ring(int p, int bank, bit [15:0] base, int count, int hint, output int found);
    bit [31:0] words[$];
    bit [31:0] data;
    int        taken = env.samples.taken(p);
    for (int n = 0; n < count; n++) begin
      env.apb.peek(ak_tb_regs::bank_word(bank, int'(16'(base + 16'(n))) % RING), data);
      words.push_back(data);
      if (env.model.active) begin
        bit [31:0] expected = env.model.read_word(ak_tb_regs::bank_word(bank,
                                                  int'(16'(base + 16'(n))) % RING));
        ak_tb_log::check(expected == data, $sformatf(
                         "capture: bank %0d index %0d is 0x%08h, model 0x%08h", bank,
                         16'(base + 16'(n)), data, expected));
      end
    end
    found = -1;
    for (int k = (hint >= 0 ? hint : 0); k + count <= taken && found < 0; k++) begin
      bit same = 1;
      for (int n = 0; n < count && same; n++) same = words[n] == sample_word(p, k + n);
      if (same) found = k;
      if (hint >= 0) break;
    end
    ak_tb_log::check(found >= 0, $sformatf(
                     "capture: ring of port %0d (bank %0d, %0d words from index %0d) is not a run of the %0d samples taken%s",
                     p, bank, count, base, taken, hint >= 0 ? " at the lead port's position" : ""));
  endtask

  virtual task body();
    bit [31:0] trig[2];
    bit [31:0] wr[2];
    bit [31:0] fill[2];
    bit [31:0] drop[2];
    bit [31:0] stat[2];
    bit [31:0] base;
    bit [31:0] data;
    bit        armed;
    int        lead;
    int        found;
    int        strobes;

    for (int p = 0; p < NUM_SPORT; p++) begin
      string path = env.cfg.path(env.cfg.stim_dir, $sformatf("port%0d.txt", p));
      if (!env.samples.port[p].load_file(path)) begin
        ak_tb_log::error($sformatf("capture: stimulus %s missing or empty", path));
        return;
      end
      env.samples.port[p].wrap = 1;
      env.samples.group_of[p] = p < 4 ? 0 : 4;
    end
    env.samples.period[0] = env.cfg.sample_period;
    env.samples.period[4] = NARROW;
    env.samples.enabled = 1;
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);

    // Channels, packet groups 1 and 2, overflow interrupt enabled. A detect
    // arms the packet group, so its relative deadline must outlast the test.
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, 32'h1 << IRQ_OVERFLOW);
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    env.apb.poke(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    cap_write(0, ak_tb_regs::CAP_CFG, 32'h0000_010F);
    cap_write(0, ak_tb_regs::CAP_BANKS, 32'h0000_3210);
    cap_write(0, ak_tb_regs::CAP_PRE, 32'(HISTORY));
    cap_write(1, ak_tb_regs::CAP_CFG, 32'h0000_0210);
    cap_write(1, ak_tb_regs::CAP_BANKS, 32'h0004_0000);
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      env.samples.pause();
      env.apb.poke(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_CTRL), 32'h1);
      env.apb.poll(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, armed);
      env.wait_cycles(16);
      env.samples.resume();
      ak_tb_log::check(armed, $sformatf("capture: channel %0d not ARMED", chan));
      if (!armed) return;
    end

    // History, triggers, then channel 0 runs past a full ring
    env.wait_cycles(200 * env.cfg.sample_period);
    cap_write(0, ak_tb_regs::CAP_TRIG, 32'h1);
    for (int n = 0; n < 4; n++) begin
      cap_read(0, ak_tb_regs::CAP_STAT, data);
      ak_tb_log::info($sformatf("capture: channel 0 CAP_STAT 0x%03h after the trigger", data));
    end
    env.wait_cycles(2 * NARROW);
    cap_write(1, ak_tb_regs::CAP_TRIG, 32'h1);
    env.wait_cycles((RING + EXTRA) * env.cfg.sample_period);

    // Counts are read with the strobes held, so they agree with each other
    env.samples.pause();
    env.wait_cycles(16);
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      cap_read(chan, ak_tb_regs::CAP_TRIGIDX, trig[chan]);
      cap_read(chan, ak_tb_regs::CAP_WRIDX, wr[chan]);
      cap_read(chan, ak_tb_regs::CAP_FILL, fill[chan]);
      cap_read(chan, ak_tb_regs::CAP_DROP, drop[chan]);
      cap_read(chan, ak_tb_regs::CAP_STAT, stat[chan]);
      ak_tb_log::info($sformatf("capture: channel %0d TRIG %0d WR %0d FILL %0d DROP %0d STAT 0x%03h",
                                chan, trig[chan], wr[chan], fill[chan], drop[chan], stat[chan]));
      ak_tb_log::check(stat[chan][2:0] == 3'd4, $sformatf(
                       "capture: channel %0d state %0d, expected TRIGGERED", chan, stat[chan][2:0]));
      ak_tb_log::check(stat[chan][10] == 1'b0, $sformatf("capture: channel %0d reports SKEW", chan));
      ak_tb_log::check(16'(wr[chan] - fill[chan]) == 16'(trig[chan] - (chan == 0 ? HISTORY : 0)),
                       $sformatf("capture: channel %0d BASE %0d, expected TRIG less the history",
                                 chan, 16'(wr[chan] - fill[chan])));
    end

    // Ring banks belong to the packet groups, with the channels as home
    for (int bank = 0; bank < 5; bank++) begin
      bit [4:0] group = bank < 4 ? 5'd1 : 5'd2;
      bit [4:0] chan  = bank < 4 ? 5'd0 : 5'd1;
      env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * bank), data);
      ak_tb_log::check(data[6:5] == 2'(OWN_GROUP) && data[4:0] == group &&
                       data[22:21] == 2'(OWN_CHAN) && data[20:16] == chan, $sformatf(
                       "capture: BANK_STAT of bank %0d is 0x%08h, expected group %0d, home channel %0d",
                       bank, data, group, chan));
    end

    // Channel 0: full ring, overflow flagged and counted, interrupt raised
    ak_tb_log::check(fill[0] == RING, $sformatf("capture: channel 0 FILL %0d, expected %0d", fill[0],
                                                RING));
    ak_tb_log::check(stat[0][8] && drop[0] > 0, $sformatf(
                     "capture: channel 0 OVF %0d with DROP %0d after running past a full ring",
                     stat[0][8], drop[0]));
    env.apb.peek(ak_tb_regs::IRQ_STATUS, data);
    ak_tb_log::check(data[IRQ_OVERFLOW] && env.trc_vif.irq === 1'b1, $sformatf(
                     "capture: IRQ_STATUS 0x%08h and o_irq %b after an overflow", data,
                     env.trc_vif.irq));

    // Every antenna holds the same strobes, and written plus dropped samples
    // account for every strobe since the history began
    base = 32'(16'(wr[0] - fill[0]));
    match_ring(0, 0, 16'(base), RING, -1, lead);
    if (lead >= 0) begin
      for (int p = 1; p < 4; p++) match_ring(p, p, 16'(base), RING, lead, found);
      strobes = env.samples.taken(0) - lead;
      ak_tb_log::check(int'(fill[0]) + int'(drop[0]) == strobes, $sformatf(
                       "capture: %0d written and %0d dropped, %0d strobes taken from the ring's oldest sample",
                       fill[0], drop[0], strobes));
    end

    // Channel 1: no loss
    ak_tb_log::check(drop[1] == 0 && !stat[1][8], $sformatf("capture: channel 1 DROP %0d", drop[1]));
    base = 32'(16'(wr[1] - fill[1]));
    match_ring(4, 4, 16'(base), int'(fill[1]), -1, lead);
    if (lead >= 0) begin
      ak_tb_log::check(lead + int'(fill[1]) == env.samples.taken(4), $sformatf(
                       "capture: channel 1 ring ends at sample %0d of %0d taken", lead + fill[1],
                       env.samples.taken(4)));
    end
    env.samples.resume();

    // No group missed its deadline or was aborted
    for (int group = 1; group <= 2; group++) begin
      read_expect(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_MISSES), 32'h0, "capture: GRP_MISSES");
      read_expect(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_ABORTS), 32'h0, "capture: GRP_ABORTS");
    end

    // Overflow status clears by writing one
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h1 << IRQ_OVERFLOW);
  endtask

endclass

// ===========================================================================
// Test names
// ===========================================================================

class ak_tb_test_list;

  static function ak_tb_test create(string name, ak_tb_env env);
    ak_test_reset_outputs     reset_outputs;
    ak_test_apb_mem           apb_mem;
    ak_test_apb_random        apb_random;
    ak_test_reset_mid_traffic reset_mid_traffic;
    ak_test_axi_idle          axi_idle;
    ak_test_gain_strobe       gain_strobe;
    ak_test_reg_reset         reg_reset;
    ak_test_fw_scalar         fw_scalar;
    ak_test_fft_capture       fft_capture;
    ak_test_capture_rings     capture_rings;
    ak_test_fw_random         fw_random;
    ak_test_reg_random        reg_random;
    ak_test_vit_decode        vit_decode;
    ak_test_vit_false_detect  vit_false_detect;
    ak_test_workload          workload;
    ak_test_dfe_framing       dfe_framing;
    ak_test_vit_allmax        vit_allmax;
    ak_test_vit_killed_save   vit_killed_save;
    ak_test_cap_trig          cap_trig;

    case (name)
      "reset_outputs":     begin reset_outputs = new(env); return reset_outputs; end
      "apb_mem":           begin apb_mem = new(env); return apb_mem; end
      "apb_random":        begin apb_random = new(env); return apb_random; end
      "reset_mid_traffic": begin reset_mid_traffic = new(env); return reset_mid_traffic; end
      "axi_idle":          begin axi_idle = new(env); return axi_idle; end
      "gain_strobe":       begin gain_strobe = new(env); return gain_strobe; end
      "reg_reset":         begin reg_reset = new(env); return reg_reset; end
      "fw_scalar":         begin fw_scalar = new(env); return fw_scalar; end
      "fft_capture":       begin fft_capture = new(env, 0); return fft_capture; end
      "fft_reset_in_job":  begin fft_capture = new(env, 1); return fft_capture; end
      "capture_rings":     begin capture_rings = new(env); return capture_rings; end
      "fft_bank":          begin fft_capture = new(env, 0, 1); return fft_capture; end
      "fft_bank_reset_in_job": begin fft_capture = new(env, 1, 1); return fft_capture; end
      "fft_bank_abort": begin
        fft_capture = new(env, 0, 1);
        fft_capture.abort_waiting = 1;
        return fft_capture;
      end
      "fw_random":         begin fw_random = new(env); return fw_random; end
      "reg_random":        begin reg_random = new(env); return reg_random; end
      "vit_decode":        begin vit_decode = new(env); return vit_decode; end
      "vit_false_detect":  begin vit_false_detect = new(env); return vit_false_detect; end
      "workload":          begin workload = new(env); return workload; end
      "dfe_framing":       begin dfe_framing = new(env); return dfe_framing; end
      "vit_allmax":        begin vit_allmax = new(env); return vit_allmax; end
      "vit_killed_save":   begin vit_killed_save = new(env); return vit_killed_save; end
      "cap_trig":          begin cap_trig = new(env); return cap_trig; end
      default:             return ak_tb_regs_tests::create(name, env);
    endcase
  endfunction

endclass
