// =============================================================================
// ak_tb_tests_bus.svh : reset, APB, AXI, gain and register tests
// =============================================================================

// ===========================================================================
// Reset and port idle values
// ===========================================================================

// Holds reset with the inputs busy, then accesses APB and a sample port in
// the first cycle after reset ends.
class ak_test_reset_outputs extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0]   data;
    apb_status_e status;

    env.samples.port[0].gen_random(4096);
    env.samples.period[0] = 1;
    env.samples.enabled = 1;

    for (int round = 0; round < 4; round++) begin
      env.assert_reset();

      // APB select held through reset must not complete
      env.apb_vif.cb.psel    <= 1'b1;
      env.apb_vif.cb.penable <= 1'b1;
      env.apb_vif.cb.paddr   <= DTCM_BASE;
      env.apb_vif.cb.pwrite  <= 1'b1;
      env.apb_vif.cb.pwdata  <= 32'hdead_beef;
      env.apb_vif.cb.pstrb   <= 4'hf;
      env.wait_cycles(2 + $urandom_range(20));
      env.apb.idle();
      @(env.sys.cb);

      // First cycle after reset: APB setup phase and a sample at the same edge
      env.release_reset();
      env.samples.countdown[0] = 0;
      env.apb.write(DTCM_BASE + ADDR_W'(4 * round), 32'h5a00_0000 | 32'(round), status, 4'hf, 0);
      ak_tb_log::check(status == APB_OKAY,
                       $sformatf("reset: first-cycle APB write ended %s", status.name()));
      env.apb.read(DTCM_BASE + ADDR_W'(4 * round), data, status, 0);
      ak_tb_log::check(status == APB_OKAY && data == (32'h5a00_0000 | 32'(round)),
                       $sformatf("reset: first-cycle write read back 0x%08h (%s)", data,
                                 status.name()));
      env.wait_cycles($urandom_range(30));
    end

    // Memories are not cleared by reset
    for (int round = 0; round < 4; round++) begin
      read_expect(DTCM_BASE + ADDR_W'(4 * round), 32'h5a00_0000 | 32'(round), "reset: DTCM kept");
    end
  endtask

endclass

// ===========================================================================
// APB memory windows
// ===========================================================================

class ak_test_apb_mem extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task window(region_e rgn, bit [ADDR_W-1:0] base, int words);
    bit [31:0]   data;
    bit [31:0]   expected[$];
    apb_status_e status;

    // Whole words, then byte lanes, then read back
    for (int n = 0; n < words; n++) begin
      expected.push_back($urandom);
      env.apb.poke(base + ADDR_W'(4 * n), expected[n]);
    end
    for (int n = 0; n < words; n++) begin
      bit [3:0]  strobe = 4'($urandom);
      bit [31:0] value  = $urandom;
      env.apb.write(base + ADDR_W'(4 * n), value, status, strobe);
      ak_tb_log::check(status == APB_OKAY, $sformatf("apb: strobed write to %s ended %s",
                                                     rgn.name(), status.name()));
      for (int b = 0; b < 4; b++) if (strobe[b]) expected[n][8*b+:8] = value[8*b+:8];
    end
    for (int n = 0; n < words; n++) begin
      read_expect(base + ADDR_W'(4 * n), expected[n], {"apb: ", rgn.name()});
    end
  endtask

  virtual task body();
    bit [31:0]   data;
    apb_status_e status;

    env.reset(4);
    window(RGN_ITCM, ITCM_BASE, 16);
    window(RGN_ITCM, ITCM_BASE + 20'h3FC0, 16);
    window(RGN_DTCM, DTCM_BASE, 16);
    window(RGN_DTCM, DTCM_BASE + 20'h1FC0, 16);
    for (int b = 0; b < NUM_BANK; b++) begin
      window(RGN_BANK, ak_tb_regs::bank_word(b, b * 61), 4);
    end
    window(RGN_BANK, ak_tb_regs::bank_word(15, 1020), 4);

    // Misaligned and unmapped addresses answer PSLVERR; the scoreboard
    // checks the error and the zero read data
    for (int n = 0; n < 40; n++) begin
      region_e rgn = region_e'($urandom_range(4));
      bit [ADDR_W-1:0] addr = rgn == RGN_REG ? REG_BASE + ADDR_W'(4 * $urandom_range(32'h3ff)) :
                                               random_addr(rgn, 256);
      if (rgn != RGN_UNMAPPED) addr[1:0] = 2'($urandom_range(3, 1));
      if ($urandom_range(1) == 1) env.apb.write(addr, $urandom, status, 4'($urandom));
      else env.apb.read(addr, data, status);
      ak_tb_log::check(status == APB_SLVERR, $sformatf("apb: 0x%05h answered %s, expected SLVERR",
                                                       addr, status.name()));
    end
    for (int n = 0; n < 8; n++) begin
      bit [ADDR_W-1:0] addr = random_addr(RGN_UNMAPPED, 1);
      env.apb.write(addr, $urandom, status);
      ak_tb_log::check(status == APB_SLVERR, $sformatf("apb: 0x%05h answered %s, expected SLVERR",
                                                       addr, status.name()));
    end

    // Partial-strobe writes to registers are errors
    env.apb.write(ak_tb_regs::GAIN, 32'h0101_0101, status, 4'b0011);
    ak_tb_log::check(status == APB_SLVERR, "apb: partial-strobe register write accepted");

    // Errors left the memories untouched
    window(RGN_DTCM, DTCM_BASE + 20'h0100, 8);
  endtask

endclass

class ak_apb_rand_txn extends ak_apb_txn;

  rand region_e rgn;
  rand bit      misalign;
  rand bit [5:0] word;
  rand bit [3:0] bank;

  constraint c_region {
    rgn dist {RGN_ITCM := 3, RGN_DTCM := 3, RGN_BANK := 4, RGN_UNMAPPED := 1, RGN_REG := 0};
  }
  constraint c_misalign { misalign dist {1'b0 := 19, 1'b1 := 1}; }
  constraint c_write_strobe { write -> strobe dist {4'hf := 6, [4'h0 : 4'he] := 4}; }

  function void post_randomize();
    case (rgn)
      RGN_ITCM: addr = ITCM_BASE + ADDR_W'({word, 2'b00});
      RGN_DTCM: addr = DTCM_BASE + ADDR_W'({word, 2'b00});
      RGN_BANK: addr = ak_tb_regs::bank_word(int'(bank), int'(word));
      default:  addr = ak_tb_test::random_addr(RGN_UNMAPPED, 1);
    endcase
    if (misalign) addr[1:0] = 2'($urandom_range(3, 1));
  endfunction

endclass

// Constrained-random APB traffic over the memory windows and unmapped space
class ak_test_apb_random extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    ak_apb_rand_txn txn = new();
    env.reset(2 + $urandom_range(6));
    for (int n = 0; n < env.cfg.iterations; n++) begin
      if (txn.randomize() == 0) ak_tb_log::error("apb: randomize failed");
      if (txn.gap > env.cfg.apb_gap_max) txn.gap = env.cfg.apb_gap_max;
      env.apb.run(txn);
    end
    ak_tb_log::check(env.sb.apb_checked == env.cfg.iterations,
                     $sformatf("apb: %0d of %0d transfers checked", env.sb.apb_checked,
                               env.cfg.iterations));
  endtask

endclass

// ===========================================================================
// Reset in mid-traffic
// ===========================================================================

// APB traffic and all five sample ports run while reset is asserted at
// random points. Each reset ends with an APB access in its first cycle.
// With +one_cycle_reset every reset is low for exactly one edge. The
// traffic then runs without idle gaps, so that the edge of the reset always
// ends the transfer under way and the bus is free for the first-cycle write.
class ak_test_reset_mid_traffic extends ak_tb_test;

  bit stop;
  bit busy;
  bit one_cycle;
  int cut_transfers;
  int low_edges;
  int low_run;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task traffic();
    ak_apb_rand_txn txn = new();
    busy = 1;
    while (!stop) begin
      if (txn.randomize() == 0) ak_tb_log::error("apb: randomize failed");
      if (one_cycle) txn.gap = 0;
      env.apb.run(txn);
      if (txn.status == APB_RESET) cut_transfers++;
    end
    busy = 0;
  endtask

  // Length of the last run of edges that sampled i_rst_n low
  task count_low();
    forever begin
      @(env.trc_vif.cb);
      if (!env.trc_vif.cb.rst_n) low_run++;
      else if (low_run > 0) begin
        low_edges = low_run;
        low_run   = 0;
      end
    end
  endtask

  virtual task body();
    bit [31:0]       data;
    bit [31:0]       value;
    apb_status_e     status;
    bit [ADDR_W-1:0] uncertain[$];

    one_cycle = $test$plusargs("one_cycle_reset");
    fork
      count_low();
    join_none

    for (int p = 0; p < NUM_SPORT; p++) begin
      env.samples.port[p].gen_random(2048);
      env.samples.port[p].wrap = 1;
      env.samples.group_of[p] = p < 4 ? 0 : 4;
    end
    env.samples.period[0] = 9;
    env.samples.period[4] = 180;
    env.samples.enabled = 1;
    env.reset(3);

    for (int round = 0; round < 6; round++) begin
      stop = 0;
      fork
        traffic();
      join_none
      env.wait_cycles(20 + $urandom_range(300));

      if (one_cycle) begin
        stop = 1;
        env.assert_reset();
      end else begin
        env.assert_reset();
        env.wait_cycles($urandom_range(12));
        stop = 1;
        while (busy) @(env.sys.cb);
        env.wait_cycles($urandom_range(4));
      end

      // Access in the first cycle after reset
      value = $urandom;
      env.release_reset();
      env.apb.write(DTCM_BASE + 20'h0800, value, status, 4'hf, 0);
      ak_tb_log::check(status == APB_OKAY,
                       $sformatf("reset: first-cycle APB write ended %s", status.name()));
      if (one_cycle) begin
        ak_tb_log::check(!busy && low_edges == 1, $sformatf(
                         "reset: one-cycle reset held for %0d edges, traffic %s", low_edges,
                         busy ? "still running" : "stopped"));
      end
      read_expect(DTCM_BASE + 20'h0800, value, "reset: first-cycle write");

      // Words whose write met the reset hold either value
      uncertain.delete();
      foreach (env.sb.maybe_old[word]) uncertain.push_back(word);
      foreach (uncertain[n]) env.apb.read(uncertain[n], data, status, 0);
    end
    ak_tb_log::check(env.resets == 7, $sformatf("reset: %0d resets applied", env.resets));
    if (one_cycle) begin
      ak_tb_log::check(cut_transfers == 6, $sformatf("reset: %0d of 6 one-cycle resets met a transfer",
                                                     cut_transfers));
    end
  endtask

endclass

// ===========================================================================
// AXI manager idle while the DMA is not built
// ===========================================================================

class ak_test_axi_idle extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int bad;
    bit traffic_done;

    env.reset(5);
    fork
      begin
        ak_apb_rand_txn txn = new();
        repeat (100) begin
          void'(txn.randomize());
          env.apb.run(txn);
        end
        traffic_done = 1;
      end
    join_none
    for (int n = 0; n < 2000; n++) begin
      @(env.axi_vif.cb);
      if (env.axi_vif.cb.awvalid || env.axi_vif.cb.wvalid || env.axi_vif.cb.arvalid ||
          !env.axi_vif.cb.bready || !env.axi_vif.cb.rready) begin
        bad++;
      end
      ak_tb_log::checks++;
    end
    ak_tb_log::check(bad == 0, $sformatf("axi: %0d cycles with an AXI output off its idle value",
                                         bad));
    ak_tb_log::check(env.axi.reads == 0 && env.axi.writes == 0, env.axi.text());
    while (!traffic_done) @(env.sys.cb);
  endtask

endclass

// ===========================================================================
// Gain words
// ===========================================================================

class ak_test_gain_strobe extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] value;
    bit [31:0] last;
    int        changes;
    int        base;

    env.reset(4);
    base = env.gain_mon.strobes;
    last = '0;
    for (int n = 0; n < 60; n++) begin
      value = $urandom & 32'h3f3f_3f3f;
      if (n % 5 == 3) value = last;
      env.apb.poke(ak_tb_regs::GAIN, value);
      if (value != last) changes++;
      last = value;
      env.wait_cycles($urandom_range(3));
    end
    env.wait_cycles(4);
    ak_tb_log::check(env.gain_mon.strobes - base == changes,
                     $sformatf("gain: %0d strobes for %0d changing writes",
                               env.gain_mon.strobes - base, changes));
    ak_tb_log::check(env.smp_vif.gain_word == {last[29:24], last[21:16], last[13:8], last[5:0]},
                     $sformatf("gain: words %p after last write 0x%08h", env.smp_vif.gain_word,
                               last));
    read_expect(ak_tb_regs::GAIN, last, "gain: register");
  endtask

endclass

// ===========================================================================
// Register window after reset
// ===========================================================================

// Every word of the register window is read after reset and compared with
// the model, which decides mapped offsets, reset values and errors.
class ak_test_reg_reset extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0]   data;
    apb_status_e status;

    env.reset(3 + $urandom_range(5));

    // Reset values stated by the register map
    read_expect(ak_tb_regs::ID, ak_tb_regs::ID_VALUE, "reg: ID");
    read_expect(ak_tb_regs::STATUS, 32'h7, "reg: STATUS");
    read_expect(ak_tb_regs::IRQ_STATUS, 32'h0, "reg: IRQ_STATUS");
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      read_expect(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), 32'h0, "reg: CTX_STATUS");
    end
    for (int group = 0; group < NUM_GROUP; group++) begin
      read_expect(REG_BASE + 20'h400 + ADDR_W'(32 * group + 32'h18), 32'h7fff_ffff,
                  "reg: GRP_MIN_SLACK");
    end

    // Every word of the window against the model
    if (!env.sb.need_model("register reset values")) return;
    for (int offset = 0; offset < 32'h1000; offset += 4) begin
      env.apb.read(REG_BASE + ADDR_W'(offset), data, status, 0);
    end
  endtask

endclass

// Random reads and writes of registers that change no control state, reads
// of every other register, and writes to read-only ones, all against the
// model. Command registers (CTX_CTRL, GRP_CMD, POST, IRQ_SET, IRQ_STATUS,
// CAP_CTRL, CAP_TRIG, CAP_REL, CAP_STAT, BANK_CTRL, TMR_CTRL) are only read.
class ak_test_reg_random extends ak_tb_test;

  typedef enum int {
    REG_RW,
    REG_RO,
    REG_COMMAND
  } reg_kind_e;

  bit [ADDR_W-1:0] plain[$];
  bit [ADDR_W-1:0] read_only[$];
  bit [ADDR_W-1:0] every[$];

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  function void add(bit [ADDR_W-1:0] base, bit [7:0] offsets[], reg_kind_e kind);
    foreach (offsets[n]) begin
      bit [ADDR_W-1:0] addr = base + ADDR_W'(offsets[n]);
      if (kind == REG_RW) plain.push_back(addr);
      if (kind == REG_RO) read_only.push_back(addr);
      every.push_back(addr);
    end
  endfunction

  virtual task body();
    bit [31:0]   data;
    apb_status_e status;

    env.reset(3);
    if (!env.sb.need_model("register comparison")) return;

    add(REG_BASE, '{8'h04, 8'h14}, REG_RW);
    add(REG_BASE, '{8'h00, 8'h08, 8'h0C}, REG_RO);
    add(REG_BASE, '{8'h10, 8'h18, 8'h1C}, REG_COMMAND);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      bit [ADDR_W-1:0] base = ak_tb_regs::ctx_reg(ctx, 8'h00);
      add(base, '{8'h08, 8'h0C, 8'h10, 8'h14, 8'h18}, REG_RW);
      add(base, '{8'h04, 8'h1C, 8'h20, 8'h24, 8'h28, 8'h2C}, REG_RO);
      add(base, '{8'h00}, REG_COMMAND);
    end
    for (int bp = 0; bp < 4; bp++) add(REG_BASE + 20'h300 + ADDR_W'(16 * bp), '{8'h0, 8'h4}, REG_RW);
    for (int group = 0; group < NUM_GROUP; group++) begin
      bit [ADDR_W-1:0] base = REG_BASE + 20'h400 + ADDR_W'(32 * group);
      add(base, '{8'h00, 8'h04}, REG_RW);
      add(base, '{8'h08, 8'h0C, 8'h10, 8'h14, 8'h18}, REG_RO);
      add(base, '{8'h1C}, REG_COMMAND);
    end
    for (int timer = 0; timer < NUM_TIMER; timer++) begin
      bit [ADDR_W-1:0] base = REG_BASE + 20'h800 + ADDR_W'(16 * timer);
      add(base, '{8'h4}, REG_RW);
      add(base, '{8'h8}, REG_RO);
      add(base, '{8'h0}, REG_COMMAND);
    end
    for (int chan = 0; chan < NUM_CHAN; chan++) begin
      bit [ADDR_W-1:0] base = ak_tb_regs::cap_reg(chan, 8'h00);
      add(base, '{8'h04, 8'h08, 8'h0C, 8'h10}, REG_RW);
      add(base, '{8'h1C, 8'h20, 8'h24, 8'h28}, REG_RO);
      add(base, '{8'h00, 8'h14, 8'h18, 8'h2C}, REG_COMMAND);
    end
    add(ak_tb_regs::GAIN, '{8'h0}, REG_RW);
    for (int bank = 0; bank < NUM_BANK; bank++) begin
      add(REG_BASE + 20'hA00 + ADDR_W'(8 * bank), '{8'h0}, REG_RO);
      add(REG_BASE + 20'hA00 + ADDR_W'(8 * bank), '{8'h4}, REG_COMMAND);
    end

    for (int n = 0; n < env.cfg.iterations; n++) begin
      int pick = $urandom_range(99);
      if (pick < 45) begin
        env.apb.write(plain[$urandom_range(plain.size() - 1)], $urandom, status);
      end else if (pick < 50) begin
        env.apb.write(read_only[$urandom_range(read_only.size() - 1)], $urandom, status);
        ak_tb_log::check(status == APB_SLVERR, "reg: write to a read-only register accepted");
      end else if (pick < 55) begin
        env.apb.write(plain[$urandom_range(plain.size() - 1)], $urandom, status,
                      4'($urandom_range(14)));
        ak_tb_log::check(status == APB_SLVERR, "reg: partial-strobe register write accepted");
      end else begin
        env.apb.read(every[$urandom_range(every.size() - 1)], data, status);
      end
    end
  endtask

endclass
