// =============================================================================
// ak_tb_tests_workload.svh : combined OFDM and narrowband receive workload
// =============================================================================

// Runs the receive programs of dv/tests/cases/workload on one framing case:
// ports 0 to 3 carry the OFDM stream at one sample in 9 cycles, port 4 the
// narrowband stream at one in 180. The packet records, the payloads in
// system memory, the group counters and the OFDM unit time per symbol are
// written to workload.log in the line forms that dv/workload/wl_run.py reads,
// which compares the payloads with the reference receivers.
class ak_test_workload extends ak_tb_test;

  localparam int              OFDM_PERIOD   = 9;
  localparam int              NB_PERIOD     = 180;
  localparam int              GROUP_OFDM    = 1;
  localparam int              GROUP_NB      = 2;
  localparam int              RECORDS       = 24;
  localparam bit [ADDR_W-1:0] RECORD_BASE   = 20'h1_1C00;
  localparam int              RECORD_STRIDE = 32'h180;
  localparam bit [31:0]       SYS_BASE[2]   = '{32'h4000_0000, 32'h4010_0000};
  localparam bit [31:0]       SYS_SLOT      = 32'h2000;
  localparam int              STAGE_DONE    = 5;
  localparam int              QUIET_CYCLES  = 6000;
  localparam bit [ADDR_W-1:0] SLACK_BASE    = 20'h1_1F80;
  localparam int              SLACK_KINDS   = 5;

  // Contexts: number, group, stack top, wake events
  localparam int              BOOT_CTX[3]   = '{0, 1, 4};
  localparam int              BOOT_GROUP[3] = '{GROUP_OFDM, GROUP_OFDM, GROUP_NB};
  localparam bit [31:0]       BOOT_SP[3]    = '{32'h1_1C00, 32'h1_1A00, 32'h1_1800};
  localparam bit [31:0]       BOOT_WAKE[3]  = '{32'h01, 32'h80, 32'h02};

  string     program_path  = "build/workload/fw/wl_rx";
  string     stim_path;
  int        drain_cycles  = 60000;
  int        deadline_scale = 1;
  bit        have_stream[2];
  int        log_fd;

  // Unit time of the OFDM group, from the issue of a job (or the unit's
  // previous completion, if later) to its completion
  longint    issued_at[NUM_UNIT][NUM_CTX][8];
  int        issued_op[NUM_UNIT][NUM_CTX][8];
  longint    last_done[NUM_UNIT];
  longint    busy[NUM_UNIT];
  longint    ofdm_instructions;
  int        ofdm_ffts;
  longint    last_activity;
  bit        measuring;

  function new(ak_tb_env env);
    super.new(env);
    void'($value$plusargs("wl_program=%s", program_path));
    void'($value$plusargs("wl_drain=%d", drain_cycles));
    void'($value$plusargs("wl_deadline_scale=%d", deadline_scale));
    if (!$value$plusargs("wl_stim=%s", stim_path)) stim_path = env.cfg.stim_dir;
  endfunction

  function bit is_ofdm_ctx(int ctx);
    return ctx == BOOT_CTX[0] || ctx == BOOT_CTX[1];
  endfunction

  // ===========================================================================
  // Trace measurement
  // ===========================================================================

  task measure();
    retire_t    rec;
    cpl_trace_t cpl;
    longint     now;
    forever begin
      @(env.trc_vif.cb);
      if (!env.trc_vif.cb.rst_n || !measuring) continue;
      now = longint'(env.sys.cb.cycle);
      rec = env.trc_vif.cb.rec;
      cpl = env.trc_vif.cb.cpl;
      if (rec.valid === 1'b1) begin
        last_activity = now;
        if (is_ofdm_ctx(int'(rec.ctx))) begin
          ofdm_instructions++;
          // Issue: unit in funct3, slot in rd
          if (rec.insn[6:0] == 7'h7B && int'(rec.insn[14:12]) < NUM_UNIT) begin
            issued_at[rec.insn[14:12]][rec.ctx][rec.insn[9:7]] = now;
            issued_op[rec.insn[14:12]][rec.ctx][rec.insn[9:7]] = int'(rec.insn[31:25]);
          end
        end
      end
      if (cpl.valid === 1'b1) begin
        int unit = int'(cpl.rec.unit);
        last_activity = now;
        if (unit < NUM_UNIT && is_ofdm_ctx(int'(cpl.rec.ctx))) begin
          longint start = issued_at[unit][cpl.rec.ctx][cpl.rec.slot];
          if (last_done[unit] > start) start = last_done[unit];
          busy[unit] += now - start;
          if (unit <= 1 && issued_op[unit][cpl.rec.ctx][cpl.rec.slot] == 1) ofdm_ffts++;
        end
        if (unit < NUM_UNIT) last_done[unit] = now;
      end
    end
  endtask

  // ===========================================================================
  // Set-up
  // ===========================================================================

  function bit load_ports();
    for (int p = 0; p < NUM_SPORT; p++) begin
      string path = env.cfg.path(stim_path, $sformatf("port%0d.txt", p));
      bit    found = env.samples.port[p].load_file(path);
      env.samples.port[p].wrap = 0;
      env.samples.group_of[p] = p < 4 ? 0 : 4;
      if (p == 0) have_stream[0] = found;
      if (p == 4) have_stream[1] = found;
      if (p > 0 && p < 4 && found != have_stream[0]) begin
        ak_tb_log::error($sformatf("workload: %s has %s the other OFDM ports", path,
                                   found ? "a file unlike" : "no file unlike"));
        return 0;
      end
    end
    env.samples.period[0] = OFDM_PERIOD;
    env.samples.period[4] = NB_PERIOD;
    if (!have_stream[0] && !have_stream[1]) begin
      ak_tb_log::error($sformatf("workload: no port files in %s", stim_path));
      return 0;
    end
    return 1;
  endfunction

  task boot(output bit ok);
    env.apb.load_image({program_path, ".itcm.hex"}, {program_path, ".dtcm.hex"}, ok);
    if (!ok) return;
    env.apb.poke(ak_tb_regs::grp_reg(GROUP_OFDM, ak_tb_regs::GRP_DEADLINE), 32'(20000 * deadline_scale));
    env.apb.poke(ak_tb_regs::grp_reg(GROUP_OFDM, ak_tb_regs::GRP_SCHED), 32'h20);
    env.apb.poke(ak_tb_regs::grp_reg(GROUP_NB, ak_tb_regs::GRP_DEADLINE), 32'd200000);
    env.apb.poke(ak_tb_regs::grp_reg(GROUP_NB, ak_tb_regs::GRP_SCHED), 32'h13);
    for (int n = 0; n < 3; n++) begin
      if (!have_stream[BOOT_GROUP[n] == GROUP_OFDM ? 0 : 1]) continue;
      env.apb.poke(ak_tb_regs::ctx_reg(BOOT_CTX[n], ak_tb_regs::CTX_WAKE), BOOT_WAKE[n]);
      env.apb.boot_ctx(BOOT_CTX[n], 32'(ITCM_BASE), BOOT_SP[n], BOOT_GROUP[n]);
    end
  endtask

  // The radio starts once every channel in use is ARMED by its program
  task wait_armed(output bit armed);
    bit [31:0] data;
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      if (!have_stream[chan]) continue;
      env.apb.poll(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 16000, armed);
      if (!armed) begin
        env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_STAT), data);
        ak_tb_log::error($sformatf("workload: channel %0d not ARMED by its program, CAP_STAT 0x%08h",
                                   chan, data));
        report_state();
        return;
      end
    end
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================

  function bit [7:0] sys_byte(bit [31:0] addr);
    bit [127:0] beat = env.axi.read_beat(addr);
    return beat[8*addr[3:0]+:8];
  endfunction

  // Without a DMA unit the move to system memory faults ILLEGAL, which
  // aborts the group and leaves the payload in its bank. The payload of the
  // stream's latest record is then read from there, and the run reports
  // where it came from.
  localparam int              PAYLOAD_BANK[2] = '{12, 14};
  localparam int              PAYLOAD_WORD[2] = '{257, 640};
  localparam int              STREAM_CTX[2]   = '{1, 4};

  task report_bank_payload(int stream, int record, int length);
    bit [31:0] cause;
    bit [31:0] value;
    bit [31:0] data;
    string     hex = "";
    env.apb.peek(ak_tb_regs::ctx_reg(STREAM_CTX[stream], ak_tb_regs::CTX_FAULT_CAUSE), cause);
    env.apb.peek(ak_tb_regs::ctx_reg(STREAM_CTX[stream], ak_tb_regs::CTX_FAULT_VALUE), value);
    if (cause[3:0] != 4'd1 || value[6:0] != 7'h7B || int'(value[14:12]) != int'(UNIT_DMA)) return;
    for (int w = 0; w < (length + 3) / 4; w++) begin
      env.apb.peek(ak_tb_regs::bank_word(PAYLOAD_BANK[stream], PAYLOAD_WORD[stream] + w), data);
      for (int b = 0; b < 4; b++) hex = {hex, $sformatf("%02x", data[8*b+:8])};
    end
    $fdisplay(log_fd, "bank %0d %0d length %0d data %s", stream, record, length, hex);
    ak_tb_log::info($sformatf("workload: stream %0d record %0d: DMA issue faulted, payload read from bank %0d",
                              stream, record, PAYLOAD_BANK[stream]));
  endtask

  task report_records(output int delivered);
    bit [31:0] word[4];
    delivered = 0;
    for (int stream = 0; stream < 2; stream++) begin
      int latest = -1;
      int latest_length = 0;
      for (int k = 0; k < RECORDS; k++) begin
        bit [ADDR_W-1:0] addr = RECORD_BASE + ADDR_W'(stream * RECORD_STRIDE + 16 * k);
        for (int w = 0; w < 4; w++) env.apb.peek(addr + ADDR_W'(4 * w), word[w]);
        if (word[1][7:0] == 0) continue;
        latest = k;
        latest_length = int'(word[2]);
        $fdisplay(log_fd, "record %0d %0d trig %0d stage %0d rate %0d crc %0d length %0d cycles %0d",
                  stream, k, word[0], word[1][7:0], word[1][15:8], word[1][16], word[2], word[3]);
        if (word[1][7:0] == STAGE_DONE && word[1][16]) begin
          bit [31:0] base  = SYS_BASE[stream] + SYS_SLOT * 32'(k);
          int        words = (int'(word[2]) + 3) / 4;
          string     hex   = "";
          if (words > SYS_SLOT / 4) words = SYS_SLOT / 4;
          for (int b = 0; b < 4 * words; b++) hex = {hex, $sformatf("%02x", sys_byte(base + 32'(b)))};
          $fdisplay(log_fd, "dma ctx %0d address %08x words %0d data %s", BOOT_CTX[stream == 0 ? 1 : 2],
                    base, words, hex);
          delivered++;
        end
      end
      if (latest >= 0 && latest_length > 0) report_bank_payload(stream, latest, latest_length);
    end
  endtask

  // Smallest slack per deadline kind, kept by the programs
  task report_slacks();
    bit [31:0] slack;
    bit [31:0] count;
    for (int kind = 0; kind < SLACK_KINDS; kind++) begin
      env.apb.peek(SLACK_BASE + ADDR_W'(8 * kind), slack);
      env.apb.peek(SLACK_BASE + ADDR_W'(8 * kind + 4), count);
      $fdisplay(log_fd, "slack kind %0d min %0d count %0d", kind, $signed(slack), count);
    end
  endtask

  task report_groups(output int misses);
    bit [31:0] miss_count;
    bit [31:0] abort_count;
    bit [31:0] slack;
    misses = 0;
    for (int group = GROUP_OFDM; group <= GROUP_NB; group++) begin
      env.apb.peek(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_MISSES), miss_count);
      env.apb.peek(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_ABORTS), abort_count);
      env.apb.peek(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_MIN_SLACK), slack);
      $fdisplay(log_fd, "group %0d misses %0d aborts %0d software_aborts 0 min_slack %0d", group,
                miss_count[15:0], abort_count[15:0], $signed(slack));
      ak_tb_log::info($sformatf("workload: group %0d misses %0d aborts %0d min_slack %0d", group,
                                miss_count[15:0], abort_count[15:0], $signed(slack)));
      misses += int'(miss_count[15:0]);
    end
    ak_tb_log::check(misses == 0, $sformatf("workload: %0d deadline misses", misses));
  endtask

  // Every sample taken at a port is written to its ring or counted in
  // CAP_DROP. A ring holds the last 1,024 indices, so the check is on the
  // count: CAP_WRIDX has advanced by one for every sample not dropped.
  task check_samples();
    bit [31:0] wr;
    bit [31:0] drop;
    bit [31:0] stat;
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      int port = chan == 0 ? 0 : 4;
      if (!have_stream[chan]) continue;
      env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_WRIDX), wr);
      env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_DROP), drop);
      env.apb.peek(ak_tb_regs::cap_reg(chan, ak_tb_regs::CAP_STAT), stat);
      $fdisplay(log_fd, "channel %0d state %0d drop %0d trig 0 taken %0d wridx %0d", chan, stat[2:0],
                drop, env.samples.taken(port), wr[15:0]);
      ak_tb_log::check(16'(wr + drop) == 16'(env.samples.taken(port)), $sformatf(
                       "workload: channel %0d wrote to index %0d with %0d dropped, %0d samples taken at port %0d",
                       chan, wr[15:0], drop, env.samples.taken(port), port));
    end
  endtask

  task report_budget();
    int symbols = ofdm_ffts / 4;
    for (int unit = 0; unit < NUM_UNIT; unit++) begin
      $fdisplay(log_fd, "budget unit %0d cycles %0d symbols %0d", unit, busy[unit], symbols);
    end
    $fdisplay(log_fd, "budget unit ctl cycles %0d symbols %0d", ofdm_instructions, symbols);
    if (symbols > 0) begin
      ak_tb_log::info($sformatf(
          "workload: per OFDM symbol CMAC0 %0d CMAC1 %0d CALU %0d VIT %0d BIT %0d DMA %0d cycles, %0d instructions (%0d symbols)",
          busy[0] / symbols, busy[1] / symbols, busy[2] / symbols, busy[3] / symbols,
          busy[4] / symbols, busy[5] / symbols, ofdm_instructions / symbols, symbols));
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  virtual task body();
    bit     ok;
    bit     armed;
    int     delivered;
    int     misses;
    longint stream_cycles;
    longint stream_end;

    if (!load_ports()) return;
    log_fd = $fopen(env.cfg.path(env.cfg.out_dir, "workload.log"), "w");
    if (log_fd == 0) begin
      ak_tb_log::error($sformatf("workload: cannot write workload.log in %s", env.cfg.out_dir));
      return;
    end
    env.samples.enabled = 0;
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);

    fork
      measure();
    join_none
    boot(ok);
    if (!ok) return;
    wait_armed(armed);
    if (!armed) return;

    // Stimulus, then the drain: the run ends once nothing has retired or
    // completed for QUIET_CYCLES, or at the drain limit
    $fdisplay(log_fd, "stream starts at cycle %0d", env.sys.cb.cycle);
    measuring = 1;
    env.samples.enabled = 1;
    stream_cycles = 0;
    if (have_stream[0]) stream_cycles = longint'(env.samples.port[0].stim_i.size()) * OFDM_PERIOD;
    if (have_stream[1] && longint'(env.samples.port[4].stim_i.size()) * NB_PERIOD > stream_cycles) begin
      stream_cycles = longint'(env.samples.port[4].stim_i.size()) * NB_PERIOD;
    end
    env.wait_cycles(int'(stream_cycles) + 2);
    stream_end = longint'(env.sys.cb.cycle);
    while (longint'(env.sys.cb.cycle) - stream_end < drain_cycles &&
           longint'(env.sys.cb.cycle) - last_activity < QUIET_CYCLES) begin
      env.wait_cycles(500);
    end
    measuring = 0;
    ak_tb_log::info($sformatf("workload: stream of %0d cycles, run ended %0d cycles after it",
                              stream_cycles, longint'(env.sys.cb.cycle) - stream_end));

    report_records(delivered);
    report_groups(misses);
    report_slacks();
    check_samples();
    report_budget();
    for (int n = 0; n < 3; n++) begin
      bit [31:0] status;
      bit [31:0] cause;
      bit [31:0] pc;
      env.apb.peek(ak_tb_regs::ctx_reg(BOOT_CTX[n], ak_tb_regs::CTX_STATUS), status);
      env.apb.peek(ak_tb_regs::ctx_reg(BOOT_CTX[n], ak_tb_regs::CTX_FAULT_CAUSE), cause);
      env.apb.peek(ak_tb_regs::ctx_reg(BOOT_CTX[n], ak_tb_regs::CTX_FAULT_PC), pc);
      if (status[2:0] == 3'(CS_IDLE)) continue;
      $fdisplay(log_fd, "context %0d state %0d fault %0d pc 0x%05x", BOOT_CTX[n], status[2:0],
                cause[3:0], pc);
      ak_tb_log::check(cause[3:0] == 0, $sformatf(
                       "workload: context %0d faulted with cause %0d at pc 0x%05h", BOOT_CTX[n],
                       cause[3:0], pc));
    end
    ak_tb_log::info($sformatf("workload: %0d payloads in system memory", delivered));
    if (env.sb.need_model("commit-by-commit comparison")) begin
      ak_tb_log::check(env.sb.retire_checked == env.retire_mon.total(), $sformatf(
                       "workload: %0d of %0d commits compared with the model", env.sb.retire_checked,
                       env.retire_mon.total()));
    end
    report_state();
  endtask

  // The run driver needs END, which only a finished run writes
  virtual task finish();
    super.finish();
    if (log_fd != 0) begin
      $fdisplay(log_fd, "END");
      $fclose(log_fd);
    end
  endtask

endclass
