// =============================================================================
// ak_tb_tests_top.svh : top-level feature tests on the job-table program
// =============================================================================

// ===========================================================================
// Address generators
// ===========================================================================

// Every address mode as the read side (A) and as the write side (D) of a
// copy on CMAC0, directed cases first, then random ones. Bank 1 keeps an
// index table in words 896 to 1,023, which no job writes.
class ak_test_agen extends ak_test_jobs;

  localparam int TABLE_FIRST = 896;

  // Banks bank_base + 0, 1 and 3 hold data, bank_base + 2 the ones, and
  // bank_base + 1 the index table. With sink_only every copy writes bank
  // bank_base + 3 and reads the other two, so a table can run any number
  // of times with the same end state.
  int bank_base;
  bit sink_only;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  function int ones_bank();
    return bank_base + 2;
  endfunction

  task fill_inputs();
    bit [31:0] words[$];
    fill_random(bank_base);
    fill_random(bank_base + 3);
    fill_random(bank_base + 1, 0, TABLE_FIRST - 1);
    for (int n = TABLE_FIRST; n < BANK_WORDS; n++) words.push_back({16'($urandom), 16'($urandom_range(127))});
    fill_bank(bank_base + 1, TABLE_FIRST, BANK_WORDS - 1, words);
    fill_value(ones_bank(), ONE);
    for (int b = bank_base; b <= bank_base + 3; b++) known[b] = 1;
  endtask

  // Source and destination for a read mode and a write mode
  function void pick_banks(int read_mode, int write_mode, output int src, output int dst);
    int choices[$] = '{bank_base, bank_base + 1, bank_base + 3};
    int table_bank = bank_base + 1;
    if (sink_only) begin
      src = read_mode == 3 ? table_bank : bank_base + $urandom_range(1);
      dst = bank_base + 3;
      return;
    end
    src = read_mode == 3 ? table_bank : choices[$urandom_range(2)];
    dst = write_mode == 3 ? table_bank : choices[$urandom_range(2)];
    while (dst == src) begin
      if (write_mode == 3) src = choices[$urandom_range(2)];
      else dst = choices[$urandom_range(2)];
    end
  endfunction

  function bit add_random_copy(int ctx, int read_mode, int write_mode, int count);
    bit [31:0] a0, a1, d0, d1;
    int src, dst;
    pick_banks(read_mode, write_mode, src, dst);
    if (!random_desc(read_mode, count, src, 0, BANK_WORDS - 1, 1, TABLE_FIRST, a0, a1)) return 0;
    if (!random_desc(write_mode, count, dst, 1,
                     dst == bank_base + 1 ? TABLE_FIRST - 1 : BANK_WORDS - 1,
                     dst != bank_base + 1, TABLE_FIRST, d0, d1)) return 0;
    add_copy(ctx, a0, a1, ones_bank(), d0, d1);
    return 1;
  endfunction

  function void directed(int ctx);
    // Unaligned stride-1 copies, both ends of the bank
    add_copy(ctx, desc0(3, 0, 13), desc1(0, 1023, 0, 0, 0), ones_bank(),
             desc0(6, 0, 13), desc1(6, 18, 3, 0, 1));
    add_copy(ctx, desc0(1017, 0, 7), desc1(1017, 1023, 3, 0, 0), ones_bank(),
             desc0(1, 0, 7), desc1(1, 7, 0, 0, 1));

    // Circular windows across the bank edge, read and written
    add_copy(ctx, desc0(1021, 1, 23), desc1(1020, 3, 0, 2, 0), ones_bank(),
             desc0(100, 0, 23), desc1(0, 1023, 3, 0, 1));
    add_copy(ctx, desc0(200, 0, 19), desc1(0, 1023, 3, 0, 0), ones_bank(),
             desc0(2, -2, 19), desc1(1016, 7, 0, 2, 1));

    // Each mode once on each side
    for (int mode = 1; mode <= 6; mode++) begin
      void'(add_random_copy(ctx, mode, 0, 8 + $urandom_range(90)));
      void'(add_random_copy(ctx, 0, mode, 8 + $urandom_range(90)));
    end
  endfunction

  virtual task body();
    bit reached;
    int rounds = 1;
    void'($value$plusargs("rounds=%d", rounds));

    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    fill_inputs();

    for (int round = 0; round < rounds; round++) begin
      jobs_table[0].delete();
      if (round == 0) directed(0);
      while (jobs_of(0) < MAX_JOBS) begin
        void'(add_random_copy(0, $urandom_range(6), $urandom_range(6), 1 + $urandom_range(160)));
      end
      banks[0] = 16'h000F;
      flags[0] = round % 2 ? FLAG_YIELD : 0;
      write_table(0);
      start_ctx(0, 1);
      go(0);
      wait_ctx(0, ST_DONE, 2000, reached);
      if (!reached) return;

      read_results(0);
      for (int n = 0; n < jobs_of(0); n++) begin
        bit [31:0] status = results[0][3 * n];
        ak_tb_log::check(status[31] && status[2:0] == 3'(UNIT_CMAC0) && status_of(status) == CST_DONE,
                         $sformatf("agen: job %0d status word 0x%08h, expected valid, CMAC0, done",
                                   n, status));
      end
      for (int bank = 0; bank <= 3; bank++) compare_bank(bank);
    end
  endtask

endclass

// Group 1 (ctx 0, banks 0 to 3) runs a bounds fault of every mode and of
// every argument check in turn, on the read side and the write side, while
// group 2 (ctx 1, banks 4 to 7) copies on the same cluster. Each fault must
// abort group 1 alone with cause BOUNDS and return its banks.
class ak_test_agen_bounds extends ak_test_agen;

  localparam int FAULT_WINDOW = 64;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  // Turns a good descriptor into one that faults, by kind
  function bit break_desc(int kind, inout bit [31:0] word0, inout bit [31:0] word1);
    int addr[$];
    int low_addr  = BANK_WORDS;
    int high_addr = -1;
    void'(ak_tb_agen::addresses(word0, word1, image[int'(word1[23:20])], addr));
    foreach (addr[e]) begin
      if (addr[e] < low_addr) low_addr = addr[e];
      if (addr[e] > high_addr) high_addr = addr[e];
    end
    case (kind)
      0: begin
        // Window one short at the top, or at the bottom
        if (high_addr > low_addr && $urandom_range(1)) word1[19:10] = 10'(high_addr - 1);
        else if (high_addr > low_addr) word1[9:0] = 10'(low_addr + 1);
        else word1[19:10] = 10'(low_addr - 1);
      end
      1: word0[20:10] = 11'(4 * (int'(word1[19:10]) - int'(word1[9:0]) + 1));
      2: word0[9:0] = word1[19:10] + 10'd1;
      3: word0[19:10] = 10'(BANK_WORDS - ak_tb_agen::count_of(word0) / 2);
      4: word0[13:10] = $urandom_range(1) ? 4'd0 : 4'd11;
      5: word0[12:10] = $urandom_range(1) ? 3'd0 : 3'd6;
      6: word0[15:13] = word0[12:10];
      7: word1[26:24] = 3'd7;
      default: ;
    endcase
    return ak_tb_agen::addresses(word0, word1, image[int'(word1[23:20])], addr) >= 0;
  endfunction

  virtual task body();
    // Fault kinds with their mode: window (linear, strided, indirect,
    // bit- and digit-reversed, FFT stage), circular step and start,
    // indirect table end, argument checks, reserved mode
    int        kinds[$] = '{0, 0, 0, 0, 0, 0, 1, 2, 3, 4, 5, 6, 7};
    int        modes[$] = '{0, 1, 3, 4, 5, 6, 2, 2, 3, 4, 5, 6, 0};
    bit        reached;
    bit [31:0] data;
    int        aborts = 0;
    int        first_restart = env.sb.aborts_restarted;
    bit [31:0] saved[NUM_BANK][BANK_WORDS];

    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    bank_base = 4;
    fill_inputs();
    bank_base = 0;
    fill_inputs();

    // Group 2 copies on banks 4 to 7 until the last fault has been seen
    bank_base = 4;
    sink_only = 1;
    while (jobs_of(1) < 12) begin
      int write_mode = $urandom_range(5);
      void'(add_random_copy(1, $urandom_range(6), write_mode == 3 ? 6 : write_mode,
                            100 + $urandom_range(300)));
    end
    sink_only = 0;
    banks[1] = 16'h00F0;
    flags[1] = FLAG_YIELD | FLAG_REPEAT;
    write_table(1);
    start_ctx(1, 2);
    go(1);
    bank_base = 0;

    for (int k = 0; k < kinds.size(); k++) begin
      bit [31:0] a0, a1, d0, d1;
      bit        on_write = k % 2 == 1 && modes[k] != 3;
      bit        broken;
      int        src = modes[k] == 3 ? 1 : 0;

      // A good copy, the faulting one, and one that must never run
      jobs_table[0].delete();
      void'(add_random_copy(0, 0, 0, 1 + $urandom_range(60)));
      for (int attempt = 0; attempt < 20 && !broken; attempt++) begin
        void'(random_desc(on_write ? 0 : modes[k], 8 + $urandom_range(56), src, 0, BANK_WORDS - 1, 1,
                          TABLE_FIRST, a0, a1));
        void'(random_desc(on_write ? modes[k] : 0, ak_tb_agen::count_of(a0), 3, 1, FAULT_WINDOW - 1,
                          0, TABLE_FIRST, d0, d1));
        if (modes[k] == 3 && on_write) continue;
        broken = on_write ? break_desc(kinds[k], d0, d1) : break_desc(kinds[k], a0, a1);
      end
      ak_tb_log::check(broken, $sformatf("bounds: no faulting descriptor of kind %0d", k));
      add_job(0, a0, a1, desc0(0, 0, ak_tb_agen::count_of(a0)), desc1(0, 1023, 2, 0, 0), d0, d1,
              32'd14, OP_VMUL);
      saved = image;
      void'(add_random_copy(0, 0, 0, 16));
      image = saved;
      banks[0] = 16'h000F;
      flags[0] = 0;
      write_table(0);
      if (k == 0) start_ctx(0, 1);
      else env.apb.poke(ak_tb_regs::POST, 32'h1);
      go(0);

      // The abort, group 1 alone. Counters are read only once the trace
      // shows the restart and the sequence has had 64 cycles to end.
      aborts++;
      reached = 0;
      for (int n = 0; n < 500 && !reached; n++) begin
        env.wait_cycles(16);
        reached = env.sb.aborts_restarted >= first_restart + aborts;
      end
      ak_tb_log::check(reached, $sformatf("bounds: kind %0d mode %0d on the %s side did not abort group 1",
                                          kinds[k], modes[k], on_write ? "write" : "read"));
      if (!reached) begin
        report_state();
        return;
      end
      env.wait_cycles(64);
      read_expect(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), 32'(aborts), "bounds: group 1 aborts");
      env.apb.poll(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_STATUS), 32'h2, 32'h0, 50, reached);
      env.apb.peek(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_STATUS), data);
      ak_tb_log::check(data[18:16] == 3'(AC_BOUNDS), $sformatf(
                       "bounds: GRP_STATUS 0x%08h after kind %0d, expected cause BOUNDS", data, k));
      read_expect(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_ABORTS), 32'h0, "bounds: group 2 aborts");
      read_results(0);
      ak_tb_log::check(status_of(results[0][0]) == CST_DONE && results[0][0][31], $sformatf(
                       "bounds: first job before the fault has status word 0x%08h", results[0][0]));
      for (int bank = 0; bank <= 3; bank++) begin
        env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * bank), data);
        ak_tb_log::check(data[6:5] == 2'(OWN_FREE) && data[14:13] == 2'(OWN_FREE), $sformatf(
                         "bounds: bank %0d BANK_STAT 0x%08h after the abort, expected FREE", bank, data));
      end

      // Elements before the fault may or may not have been written
      fill_random(3, 0, FAULT_WINDOW - 1);
    end
    for (int bank = 0; bank <= 3; bank++) compare_bank(bank);

    env.apb.poke(region(1, W_FLAGS), FLAG_YIELD);
    wait_ctx(1, ST_DONE, 4000, reached);
    env.apb.peek(region(1, W_PASSES), data);
    ak_tb_log::info($sformatf("bounds: group 2 ran its table %0d times", data));
    read_results(1);
    for (int n = 0; n < jobs_of(1); n++) begin
      ak_tb_log::check(status_of(results[1][3 * n]) == CST_DONE && results[1][3 * n][31], $sformatf(
                       "bounds: group 2 job %0d status word 0x%08h", n, results[1][3 * n]));
    end
    for (int bank = 4; bank <= 7; bank++) compare_bank(bank);
    read_expect(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_ABORTS), 32'h0, "bounds: group 2 aborts");
  endtask

endclass

// ===========================================================================
// MAC cluster operations
// ===========================================================================

// Every operation of the MAC cluster at every size its document allows,
// with both rounding shifts and conjugation, checked by the model on each
// completion and on the banks. Bank 0 holds full-scale data, bank 1 small
// data, and banks 2 and 3 take outputs and FFT work. +unit=1 runs CMAC1.
class ak_test_cmac_ops extends ak_test_jobs;

  int unit;
  bit audit;

  // Context, first of the four banks and words of each bank that jobs use
  int job_ctx    = 0;
  int first_bank = 0;
  int span       = BANK_WORDS;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  // +unit=2 spreads the jobs over both clusters
  function int cluster();
    return unit < 2 ? unit : $urandom_range(1);
  endfunction

  function void add_fft(int size, bit inverse, bit scan, int h_in);
    int n      = 16 << (2 * size);
    int stages = size + 2;
    int base   = n * $urandom_range(span / n - 1);
    int work   = n * $urandom_range(span / n - 1);
    int src    = $urandom_range(1);
    bit [31:0] a0 = desc0(base, scan ? 0 : (stages | (1 << 6)), n);
    bit [31:0] a1 = desc1(base, base + n - 1, first_bank + src, scan ? 0 : 6, 0);
    bit [31:0] b0 = desc0(work, stages, n);
    bit [31:0] b1 = desc1(work, work + n - 1, first_bank + 2, 6, 1);
    add_job(job_ctx, a0, a1, b0, b1, 32'h0, 32'h0,
            32'(size) | (32'(inverse) << 2) | (32'(scan) << 3) | (32'(h_in) << 4), OP_FFT, cluster());
  endfunction

  function bit [31:0] plain_param(bit conj);
    return 32'($urandom_range(20)) | (32'(conj) << 5);
  endfunction

  function void add_dot(int count);
    int a_base = $urandom_range(span - count);
    int b_base = $urandom_range(span - count);
    add_job(job_ctx, desc0(a_base, 0, count), desc1(0, 1023, first_bank + $urandom_range(1), 0, 0),
            desc0(b_base, 0, count), desc1(0, 1023, first_bank + 3, 0, 0), 32'h0, 32'h0,
            plain_param($urandom_range(1)), OP_DOT, cluster());
  endfunction

  // Lag n reads A from A.base + n, and a linear read does not wrap
  function void add_corr(int taps, int lags);
    int a_base = $urandom_range(span - taps - lags);
    int b_base = $urandom_range(span - taps);
    int d_base = $urandom_range(span - lags);
    add_job(job_ctx, desc0(a_base, 0, taps), desc1(0, 1023, first_bank + 0, 0, 0),
            desc0(b_base, 0, taps), desc1(0, 1023, first_bank + 1, 0, 0),
            desc0(d_base, 0, lags), desc1(0, 1023, first_bank + 2 + $urandom_range(1), 0, 1),
            plain_param($urandom_range(1)), OP_CORR, cluster());
  endfunction

  function void add_vmul(int count);
    int a_base = $urandom_range(span - count);
    int b_base = $urandom_range(span - count);
    int d_base = $urandom_range(span - count);
    add_job(job_ctx, desc0(a_base, 0, count), desc1(0, 1023, first_bank + 1, 0, 0),
            desc0(b_base, 0, count), desc1(0, 1023, first_bank + 0, 0, 0),
            desc0(d_base, 0, count), desc1(0, 1023, first_bank + 2 + $urandom_range(1), 0, 1),
            plain_param($urandom_range(1)), OP_VMUL, cluster());
  endfunction

  function void add_matvec(int rows, int cols, int vectors);
    int a_base = $urandom_range(span - 4 * vectors);
    int b_base = $urandom_range(span - 16);
    int d_base = $urandom_range(span - 4 * vectors);
    add_job(job_ctx, desc0(a_base, 0, 4 * vectors), desc1(0, 1023, first_bank + 1, 0, 0),
            desc0(b_base, 0, 16), desc1(0, 1023, first_bank + 0, 0, 0),
            desc0(d_base, 0, 4 * vectors), desc1(0, 1023, first_bank + 2 + $urandom_range(1), 0, 1),
            32'($urandom_range(20)) | (32'(rows - 1) << 8) | (32'(cols - 1) << 10), OP_MATVEC, cluster());
  endfunction

  // One ALU cluster job of ops 1 to 7 (ADD, SUB, COPY, MAG2, MAX, ROT,
  // CORDIC) with its descriptor set. ROT runs with parameter words 1 and 2
  // as jobs.c leaves them, at zero.
  function void add_calu_op();
    int        count  = 1 + $urandom_range(span - 1);
    int        op     = 1 + $urandom_range(6);
    int        swap   = $urandom_range(1);
    int        a_base = $urandom_range(span - count);
    int        b_base = $urandom_range(span - count);
    int        d_base = $urandom_range(span - count);
    bit [31:0] param  = 32'h0;
    if (op == 4) param = 32'($urandom_range(31)) << 8;
    if (op == 5) param = 32'($urandom_range(1));
    add_job(job_ctx, desc0(a_base, 0, count), desc1(0, 1023, first_bank + swap, 0, 0),
            desc0(b_base, 0, count), desc1(0, 1023, first_bank + 1 - swap, 0, 0),
            desc0(d_base, 0, count), desc1(0, 1023, first_bank + 2 + $urandom_range(1), 0, 1), param, op,
            UNIT_CALU);
  endfunction

  // One whole Viterbi block (first and last) of random soft values at a
  // random puncturing pattern, terminated or truncated, from state 0 or all
  // states equal. The input count covers rate 1/2, so punctured blocks leave
  // values unread.
  function void add_vit_op();
    bit [31:0] patterns[4] = '{32'h0000_0101, 32'h0001_0103, 32'h0002_0503, 32'h0004_150B};
    int        steps  = 1 + $urandom_range(499);
    int        words  = (steps + 1) / 2;
    int        a_base = $urandom_range(span - words);
    int        d_base = $urandom_range(span - 40);
    bit [31:0] p0     = 32'h0000_795B | (32'h3 << 16) | (32'($urandom_range(1)) << 19) |
                        (32'($urandom_range(1)) << 20);
    ext_params[job_ctx].push_back(32'(steps));
    ext_params[job_ctx].push_back(patterns[$urandom_range(3)]);
    ext_params[job_ctx].push_back(32'h0);
    add_job(job_ctx, desc0(a_base, 0, words), desc1(0, 1023, first_bank + $urandom_range(1), 0, 0),
            desc0(d_base, 0, 40), desc1(0, 1023, first_bank + 2 + $urandom_range(1), 0, 1), 32'h0, 32'h0, p0,
            1 | CTL_EXT, UNIT_VIT);
  endfunction

  // One Viterbi block cut into 2 to 4 chained jobs. Each job takes a whole
  // number of pattern periods that fills whole input words, so the input of
  // the next job starts at a word. Its output base is moved on by jobs.c
  // from the A field of the job before, and the state area sits above the
  // span, ending at word 1,023 at the latest for the largest area of the
  // decoder document. +chain_least_steps sets the shortest job, so that every
  // job that is not last can be made to end at or beyond its first decision
  // and write output.
  function void add_vit_chain(int jobs);
    bit [31:0] patterns[4]  = '{32'h0000_0101, 32'h0001_0103, 32'h0002_0503, 32'h0004_150B};
    int        quantum[4]   = '{2, 8, 3, 10};
    int        per_quantum[4] = '{1, 3, 1, 3};
    int        rate         = $urandom_range(3);
    int        lengths[$];
    int        in_words     = 0;
    int        steps        = 0;
    int        a_base;
    int        d_base;
    int        state_base   = 600 + $urandom_range(188);
    int        bank_in      = first_bank + $urandom_range(1);
    int        bank_out     = first_bank + 2 + $urandom_range(1);
    bit [31:0] p0           = 32'h0000_795B | (32'($urandom_range(1)) << 19) | (32'($urandom_range(1)) << 20);
    int        least        = 1;
    if ($value$plusargs("chain_least_steps=%d", least)) least = (least + quantum[rate] - 1) / quantum[rate];
    for (int k = 0; k < jobs; k++) begin
      int most  = 180 / (per_quantum[rate] * jobs);
      int units = least + $urandom_range(most > least ? most - least : 0);
      lengths.push_back(units * quantum[rate]);
      in_words += units * per_quantum[rate];
      steps    += units * quantum[rate];
    end
    a_base = $urandom_range(span - in_words);
    d_base = $urandom_range(span - (steps + 31) / 32 - 1);
    for (int k = 0; k < jobs; k++) begin
      int        words = lengths[k] / quantum[rate] * per_quantum[rate];
      bit [31:0] flags_word = k == 0 ? 32'h1 << 16 : 32'h1 << 18;
      if (k == jobs - 1) flags_word |= 32'h1 << 17;
      ext_params[job_ctx].push_back(32'(lengths[k]) | (32'(state_base) << 16));
      ext_params[job_ctx].push_back(patterns[rate]);
      ext_params[job_ctx].push_back(32'h0);
      add_job(job_ctx, desc0(a_base, 0, words), desc1(0, 1023, bank_in, 0, 0),
              desc0(d_base, 0, (steps + 31) / 32 + 1), desc1(0, 1023, bank_out, 0, 1), 32'h0, 32'h0,
              p0 | flags_word, 1 | CTL_EXT | (k > 0 ? CTL_CHAIN : 0), UNIT_VIT);
      a_base += words;
    end
  endfunction

  // One DEMAP job of a random modulation, shift, spacing and scale, with
  // weights from B or the job scale. D holds b LLR bytes a symbol, so the
  // element count is limited by the span of D.
  function void add_demap_op();
    int        bits[5] = '{1, 2, 4, 6, 8};
    int        modulation = $urandom_range(4);
    bit        weight     = $urandom_range(1);
    int        limit      = span * 4 / bits[modulation] < span ? span * 4 / bits[modulation] : span;
    int        count      = 1 + $urandom_range(limit - 1);
    int        words      = (count * bits[modulation] + 3) / 4;
    int        swap       = $urandom_range(1);
    int        a_base     = $urandom_range(span - count);
    int        b_base     = $urandom_range(span - count);
    int        d_base     = $urandom_range(span - words);
    bit [31:0] b0         = weight ? desc0(b_base, 0, count) : 32'h0;
    bit [31:0] b1         = weight ? desc1(0, 1023, first_bank + 1 - swap, 0, 0) : 32'h0;
    ext_params[job_ctx].push_back({16'($urandom), 16'($urandom_range(1, 4096))});
    ext_params[job_ctx].push_back(32'h0);
    ext_params[job_ctx].push_back(32'h0);
    add_job(job_ctx, desc0(a_base, 0, count), desc1(0, 1023, first_bank + swap, 0, 0), b0, b1,
            desc0(d_base, 0, words), desc1(0, 1023, first_bank + 2 + $urandom_range(1), 0, 1),
            32'(modulation) | (32'(weight) << 3) | (32'($urandom_range(31)) << 8),
            (8 + int'(weight)) | CTL_EXT, UNIT_CALU);
  endfunction

  // One bit accelerator job of ops 1 to 6 (DEINT_RC, DEINT_TAB, DESCRAMBLE,
  // CRC, PACK, UNPACK) within the span: IN from the first or second bank,
  // OUT to the third or fourth, the table from the other of the first two
  function void add_bit_op();
    int        op      = 1 + $urandom_range(5);
    int        swap    = $urandom_range(1);
    int        in_words;
    int        out_words = 0;
    int        tab_words = 0;
    int        n;
    bit [31:0] param[4] = '{default: 32'h0};
    bit [31:0] out0    = 32'h0;
    bit [31:0] out1    = 32'h0;
    bit [31:0] tab0    = 32'h0;
    bit [31:0] tab1    = 32'h0;
    int        in_base;
    case (op)
      1: begin
        int rows, columns, log_e;
        do begin
          rows    = 1 + $urandom_range(63);
          columns = 1 + $urandom_range(63);
          log_e   = $urandom_range(3);
          n       = rows * columns << log_e;
        end while (n > 4 * span || n > 2048 || ((rows << log_e) + 15) / 16 * columns > 128);
        in_words  = (n + 3) / 4;
        out_words = in_words;
        param[0]  = 32'(rows) | (32'(columns) << 11) | (32'(log_e) << 22);
      end
      2: begin
        n         = 1 + $urandom_range(2 * span - 1);
        in_words  = (n + 3) / 4;
        out_words = in_words;
        tab_words = (n + 1) / 2;
        param[0]  = 32'(n);
      end
      3: begin
        bit recover = $urandom_range(1);
        n         = (recover ? 32 : 1) + $urandom_range(32 * span - (recover ? 32 : 1));
        in_words  = (n + 31) / 32;
        out_words = in_words;
        param[0]  = 32'(n) | (32'(recover) << 16);
        param[1]  = $urandom_range(3) == 0 ? 32'h0000_0048 : $urandom | 32'h1;
        param[2]  = $urandom;
      end
      4: begin
        int width = 1 + $urandom_range(31);
        bit refin = $urandom_range(1);
        n         = 1 + $urandom_range(32 * span - 64);
        if (!refin) n = (n + 7) / 8 * 8;
        in_words  = (n + width + 31) / 32;
        param[0]  = 32'(n) | (32'(width) << 16) | (32'(refin) << 22) | (32'($urandom_range(1)) << 23);
        param[1]  = $urandom;
        param[2]  = $urandom;
        param[3]  = $urandom;
      end
      5: begin
        n         = 1 + $urandom_range(4 * span - 1);
        in_words  = (n + 3) / 4;
        out_words = (n + 31) / 32;
        param[0]  = 32'(n) | (32'($urandom_range(7)) << 16);
      end
      default: begin
        n         = 1 + $urandom_range(4 * span - 1);
        in_words  = (n + 31) / 32;
        out_words = (n + 3) / 4;
        param[0]  = 32'(n) | (32'($urandom_range(31)) << 16);
      end
    endcase
    in_base = $urandom_range(span - in_words);
    if (out_words > 0) begin
      out0 = desc0($urandom_range(span - out_words), 0, out_words);
      out1 = desc1(0, 1023, first_bank + 2 + $urandom_range(1), 0, 1);
    end
    if (tab_words > 0) begin
      tab0 = desc0($urandom_range(span - tab_words), 0, tab_words);
      tab1 = desc1(0, 1023, first_bank + 1 - swap, 0, 0);
    end
    for (int word = 1; word < 4; word++) ext_params[job_ctx].push_back(param[word]);
    add_job(job_ctx, desc0(in_base, 0, in_words), desc1(0, 1023, first_bank + swap, 0, 0), out0, out1,
            tab0, tab1, param[0], op | CTL_EXT, UNIT_BIT);
  endfunction

  // One VMUL with lane sums (ak_cmac.rst 5.8): pairs or all four lanes,
  // random shift, conjugation and per-lane alignment of A. Half of the jobs
  // read linear streams of a random length, the others the antenna layouts
  // of the cluster document at the largest size the span holds, A and B
  // reversed over n bits or digits and D reversed over one less, so that
  // each group is one bin of every antenna and D comes out in bin order.
  // A job past the first EXT_JOBS keeps the alignment of the job before.
  function void add_lane_sum_op();
    int        group  = $urandom_range(1) ? 4 : 2;
    int        swap   = $urandom_range(1);
    bit [31:0] align  = {16'h0, 4'($urandom_range(15)), 4'($urandom_range(15)), 4'($urandom_range(3)),
                         4'($urandom_range(3))};
    bit [31:0] param0 = 32'($urandom_range(12, 20)) | (32'($urandom_range(1)) << 5) | (32'(group / 2) << 6);
    int        ctl    = OP_VMUL;
    int        a_bank = first_bank + swap;
    int        b_bank = first_bank + 1 - swap;
    int        d_bank = first_bank + 2 + $urandom_range(1);
    if (jobs_of(job_ctx) < EXT_JOBS) begin
      ext_params[job_ctx].push_back(align);
      ext_params[job_ctx].push_back(32'h0);
      ext_params[job_ctx].push_back(32'h0);
      ctl |= CTL_EXT;
    end
    if ($urandom_range(1)) begin
      int count  = group * (1 + $urandom_range(span / group - 1));
      int a_base = $urandom_range(span - count);
      int b_base = $urandom_range(span - count);
      int d_base = $urandom_range(span - count / group);
      add_job(job_ctx, desc0(a_base, 0, count), desc1(0, 1023, a_bank, 0, 0), desc0(b_base, 0, count),
              desc1(0, 1023, b_bank, 0, 0), desc0(d_base, 0, count / group), desc1(0, 1023, d_bank, 0, 1),
              param0, ctl, cluster());
    end else if (group == 2) begin
      int width  = $clog2(span);
      int count  = 1 << width;
      int d_base = (count / 2) * $urandom_range(span / (count / 2) - 1);
      add_job(job_ctx, desc0(0, width, count), desc1(0, 1023, a_bank, 4, 0), desc0(0, width, count),
              desc1(0, 1023, b_bank, 4, 0), desc0(d_base, width - 1, count / 2), desc1(0, 1023, d_bank, 4, 1),
              param0, ctl, cluster());
    end else begin
      int digits = $clog2(span) / 2;
      int count  = 1 << (2 * digits);
      int d_base = (count / 4) * $urandom_range(span / (count / 4) - 1);
      add_job(job_ctx, desc0(0, digits, count), desc1(0, 1023, a_bank, 5, 0), desc0(0, digits, count),
              desc1(0, 1023, b_bank, 5, 0), desc0(d_base, digits - 1, count / 4), desc1(0, 1023, d_bank, 5, 1),
              param0, ctl, cluster());
    end
  endfunction

  function void add_random_op();
    int sizes = span >= 1024 ? 4 : span >= 256 ? 3 : span >= 64 ? 2 : 1;
    case ($urandom_range(4))
      0: add_fft($urandom_range(sizes - 1), $urandom_range(1), $urandom_range(1), $urandom_range(3));
      1: add_dot(1 + $urandom_range(span - 1));
      2: add_corr(1 + $urandom_range(24), 1 + $urandom_range(48));
      3: add_vmul(1 + $urandom_range(span - 1));
      default: add_matvec(1 + $urandom_range(3), 1 + $urandom_range(3), 1 + $urandom_range(16));
    endcase
  endfunction

  // +audit: the ends of the ranges of the cluster document. First a DOT of
  // a full-scale vector with its own conjugate (bank 3 holds a copy of
  // bank 0), which runs the 40-bit accumulator into saturation, then CORR
  // with 1,023 taps and with 1,020 lags, MATVEC over 256 vectors, shifts 0
  // and 31 on every operation with and without conjugation, and FFT input
  // headroom from 5 to 15
  function void add_audit();
    int shifts[2] = '{0, 31};
    add_job(job_ctx, desc0(0, 0, 1024), desc1(0, 1023, first_bank + 0, 0, 0),
            desc0(0, 0, 1024), desc1(0, 1023, first_bank + 3, 0, 0), 32'h0, 32'h0, 32'h0000_0020,
            OP_DOT, cluster());
    add_corr(1023, 1);
    add_corr(256, 8);
    add_corr(4, 1020);
    add_matvec(4, 4, 256);
    add_matvec(3, 2, 256);
    foreach (shifts[k]) begin
      bit [31:0] param = 32'(shifts[k]) | (32'(k) << 5);
      add_job(job_ctx, desc0(0, 0, 1024), desc1(0, 1023, first_bank + 1, 0, 0),
              desc0(0, 0, 1024), desc1(0, 1023, first_bank + 0, 0, 0), 32'h0, 32'h0, param, OP_DOT,
              cluster());
      add_job(job_ctx, desc0(0, 0, 1024), desc1(0, 1023, first_bank + 0, 0, 0),
              desc0(0, 0, 1024), desc1(0, 1023, first_bank + 1, 0, 0),
              desc0(0, 0, 1024), desc1(0, 1023, first_bank + 2, 0, 1), param, OP_VMUL, cluster());
      add_job(job_ctx, desc0(16, 0, 16), desc1(0, 1023, first_bank + 0, 0, 0),
              desc0(0, 0, 16), desc1(0, 1023, first_bank + 1, 0, 0),
              desc0(0, 0, 16), desc1(0, 1023, first_bank + 2, 0, 1), param, OP_CORR, cluster());
      add_job(job_ctx, desc0(0, 0, 64), desc1(0, 1023, first_bank + 1, 0, 0),
              desc0(0, 0, 16), desc1(0, 1023, first_bank + 0, 0, 0),
              desc0(0, 0, 64), desc1(0, 1023, first_bank + 2, 0, 1),
              32'(shifts[k]) | (32'h3 << 8) | (32'h3 << 10), OP_MATVEC, cluster());
    end
    for (int h_in = 5; h_in < 16; h_in++) add_fft(h_in % 2, h_in % 3 == 0, 0, h_in);
  endfunction

  // Full-scale data in the first bank and small data in the second
  task fill_operands();
    bit [31:0] words[$];
    fill_random(first_bank, 0, span - 1);
    for (int n = 0; n < span; n++) begin
      words.push_back({16'($signed(11'($urandom))), 16'($signed(11'($urandom)))});
    end
    fill_bank(first_bank + 1, 0, span - 1, words);
    fill_random(first_bank + 2, 0, span - 1);
    fill_random(first_bank + 3, 0, span - 1);
  endtask

  // An undefined op code completes ABORTED in this release of the cluster
  // document and refused (ERROR) in the next; the model holds the exact
  // status on every completion
  function bit status_ok(int n, bit [31:0] word);
    int op = int'(jobs_table[0][8 * n + 7][2:0]);
    if (!word[31] || word[2:0] != 3'(jobs_table[0][8 * n + 7][4])) return 0;
    if (op >= 6) return status_of(word) == CST_ABORTED || status_of(word) == CST_ERROR;
    return status_of(word) == CST_DONE || status_of(word) == CST_SATURATED;
  endfunction

  virtual task body();
    bit        reached;
    int        jobs;
    int        first = 0;
    int        dot_counts[$]  = '{1, 3, 4, 5, 255, 1024};
    int        corr_taps[$]   = '{1, 2, 4, 7, 16, 33};
    int        vmul_counts[$] = '{1, 2, 6, 64, 513, 1024};

    void'($value$plusargs("unit=%d", unit));
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    fill_operands();
    audit = $test$plusargs("audit");
    if ($test$plusargs("lane_sums")) begin
      // lane sums, then plain jobs that find parameter word 1 still set
      while (jobs_of(0) < 2 * EXT_JOBS) add_lane_sum_op();
      add_vmul(1 + $urandom_range(span - 1));
      add_dot(1 + $urandom_range(span - 1));
      add_corr(1 + $urandom_range(24), 1 + $urandom_range(40));
      add_matvec(1 + $urandom_range(3), 1 + $urandom_range(3), 1 + $urandom_range(8));
    end else if (audit) begin
      bit [31:0] copy[$];
      for (int n = 0; n < span; n++) copy.push_back(image[first_bank][n]);
      fill_bank(first_bank + 3, 0, span - 1, copy);
      add_audit();
    end else begin
      for (int size = 0; size < 4; size++) begin
        for (int inverse = 0; inverse < 2; inverse++) begin
          add_fft(size, inverse, 1, 0);
          add_fft(size, inverse, 0, $urandom_range(4));
        end
      end
      foreach (dot_counts[k]) add_dot(dot_counts[k]);
      foreach (corr_taps[k]) add_corr(corr_taps[k], 1 + $urandom_range(40));
      foreach (vmul_counts[k]) add_vmul(vmul_counts[k]);
      for (int rows = 1; rows <= 4; rows++) begin
        for (int cols = 1; cols <= 4; cols++) add_matvec(rows, cols, 1 + $urandom_range(8));
      end
    end
    add_job(0, desc0(0, 0, 8), desc1(0, 1023, 0, 0, 0), desc0(0, 0, 8), desc1(0, 1023, 1, 0, 0),
            32'h0, 32'h0, 32'h0, 6, cluster());
    add_job(0, desc0(0, 0, 8), desc1(0, 1023, 0, 0, 0), desc0(0, 0, 8), desc1(0, 1023, 1, 0, 0),
            32'h0, 32'h0, 32'h0, 7, cluster());

    // Tables of at most MAX_JOBS, each run by a fresh start of ctx 0
    banks[0] = 16'h000F;
    flags[0] = 0;
    jobs     = jobs_of(0);
    while (first < jobs) begin
      int count = jobs - first < MAX_JOBS ? jobs - first : MAX_JOBS;
      write_table(0, first, count);
      start_ctx(0, 1);
      go(0);
      wait_ctx(0, ST_DONE, 4000, reached);
      if (!reached) return;
      for (int n = 0; n < count; n++) begin
        bit [31:0] data;
        env.apb.peek(region(0, W_RESULT + 4 * n), data);
        ak_tb_log::check(status_ok(first + n, data), $sformatf(
                         "cmac: job %0d (op %0d) status word 0x%08h", first + n,
                         jobs_table[0][8 * (first + n) + 7][2:0], data));
        if (audit && first + n == 0) begin
          ak_tb_log::check(status_of(data) == CST_SATURATED, $sformatf(
                           "cmac: DOT of a full-scale vector with its conjugate, status word 0x%08h", data));
        end
      end
      first += count;
    end
    for (int bank = 0; bank <= 3; bank++) compare_bank(bank);
  endtask

endclass

// ===========================================================================
// Preemption
// ===========================================================================

// A task's output must not depend on where and how often it is preempted.
// ctx 0 (group 1) runs one random table of MAC jobs with a scalar checksum,
// first alone and then with the same inputs while group 2 runs MAC jobs on
// banks 4 to 7, two timer-woken groups of higher rank take the controller at
// each of its yields and waits, and with +halt_preempt APB halts and
// resumes ctx 0 at random points. Banks, result words and checksum of the
// two runs must be identical.
class ak_test_preempt extends ak_test_cmac_ops;

  bit [31:0] inputs[4][$];
  bit [31:0] alone_banks[4][$];
  bit [31:0] alone_results[$];
  bit [31:0] alone_sum;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task snapshot(ref bit [31:0] words[4][$]);
    bit [31:0] data;
    for (int bank = 0; bank < 4; bank++) begin
      words[bank].delete();
      for (int n = 0; n < span; n++) begin
        env.apb.peek(ak_tb_regs::bank_word(bank, n), data);
        words[bank].push_back(data);
      end
    end
  endtask

  task run_task(output bit finished);
    start_ctx(0, 1);
    go(0);
    wait_ctx(0, ST_DONE, 6000, finished);
  endtask

  // Halts ctx 0 for a few cycles at random points until it is done
  task halt_resume(ref bit stop);
    bit [31:0] data;
    while (!stop) begin
      env.wait_cycles(20 + $urandom_range(400));
      if (stop) break;
      env.apb.poke(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_CTRL), 32'h2);
      if ($test$plusargs("halt_log")) ak_tb_log::info("preempt: HALT of ctx 0 written");
      env.wait_cycles($urandom_range(60));
      env.apb.poke(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_CTRL), 32'h4);
      if ($test$plusargs("halt_log")) ak_tb_log::info("preempt: RESUME of ctx 0 written");
    end
  endtask

  virtual task body();
    bit        finished;
    bit        stop;
    bit [31:0] data;
    int        differ;
    bit [31:0] preempted_banks[4][$];

    span = 256;
    void'($value$plusargs("span=%d", span));
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    fill_operands();
    for (int bank = 0; bank < 4; bank++) begin
      for (int n = 0; n < span; n++) inputs[bank].push_back(image[bank][n]);
    end
    // +calu puts ALU cluster kernels under preemption instead of MAC ones,
    // +vit, +vit_chain, +demap and +bit a shorter table of whole Viterbi
    // blocks, chained Viterbi blocks, DEMAP jobs or bit accelerator jobs
    if ($test$plusargs("vit") && !$test$plusargs("vit_chain")) begin
      while (jobs_of(0) < EXT_JOBS) add_vit_op();
    end else if ($test$plusargs("vit_chain")) begin
      while (jobs_of(0) < EXT_JOBS) begin
        int left = EXT_JOBS - jobs_of(0);
        add_vit_chain(left < 2 ? 1 : 2 + $urandom_range((left < 4 ? left : 4) - 2));
      end
    end else if ($test$plusargs("demap")) begin
      while (jobs_of(0) < EXT_JOBS) add_demap_op();
    end else if ($test$plusargs("bit")) begin
      while (jobs_of(0) < EXT_JOBS) add_bit_op();
    end else if ($test$plusargs("lane_sums")) begin
      while (jobs_of(0) < EXT_JOBS) add_lane_sum_op();
    end else begin
      while (jobs_of(0) < MAX_JOBS) begin
        if ($test$plusargs("calu")) add_calu_op();
        else add_random_op();
      end
    end
    banks[0] = 16'h000F;
    flags[0] = FLAG_SUM | FLAG_YIELD;
    write_table(0);
    if ($test$plusargs("jobs_log")) begin
      for (int n = 0; n < jobs_of(0); n++) begin
        string line = $sformatf("preempt: job %0d words", n);
        for (int word = 0; word < 8; word++) line = {line, $sformatf(" %08h", jobs_table[0][8 * n + word])};
        for (int word = 3 * n; word < 3 * n + 3 && word < ext_params[0].size(); word++) begin
          line = {line, $sformatf(" %08h", ext_params[0][word])};
        end
        ak_tb_log::info(line);
      end
    end

    // Alone
    run_task(finished);
    if (!finished) return;
    snapshot(alone_banks);
    read_results(0);
    alone_results = results[0];
    alone_sum     = sums[0];
    if ($test$plusargs("demap") || $test$plusargs("bit") || $test$plusargs("vit_chain") ||
        $test$plusargs("lane_sums")) begin
      for (int n = 0; n < jobs_of(0); n++) begin
        bit [31:0] status = alone_results[3 * n];
        ak_tb_log::check(status[31] && (status_of(status) == CST_DONE || status_of(status) == CST_SATURATED),
                         $sformatf("preempt: job %0d (control 0x%02h) completed with status word 0x%08h",
                                   n, jobs_table[0][8 * n + 7][7:0], status));
      end
    end

    // Competitors: MAC jobs of group 2, and groups 3 and 4 of a higher
    // rank woken by periodic timers
    job_ctx    = 1;
    first_bank = 4;
    fill_operands();
    while (jobs_of(1) < 12) add_random_op();
    banks[1] = 16'h00F0;
    flags[1] = FLAG_YIELD | FLAG_REPEAT;
    write_table(1);
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_SCHED), 32'h12);
    env.apb.poke(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_SCHED), 32'h22);
    env.apb.poke(ak_tb_regs::grp_reg(3, ak_tb_regs::GRP_SCHED), 32'h70);
    env.apb.poke(ak_tb_regs::grp_reg(4, ak_tb_regs::GRP_SCHED), 32'h40);
    for (int ctx = 2; ctx <= 3; ctx++) begin
      int timer = ctx - 2;
      env.apb.poke(region(ctx, W_COUNT), 32'h00FF_FFFF);
      env.apb.poke(region(ctx, W_FLAGS), FLAG_SPIN);
      env.apb.poke(region(ctx, W_STATE), ST_BOOT);
      env.apb.poke(region(ctx, W_WAIT), 32'h100 << timer);
      // A spin round takes up to about 60 cycles, so a shorter period would
      // keep the higher-ranked group on the controller for good
      env.apb.poke(20'h2_0804 + ADDR_W'(16 * timer), 32'(120 + $urandom_range(200)));
      env.apb.poke(20'h2_0800 + ADDR_W'(16 * timer), 32'h3 | (32'(ctx + 1) << 8));
      start_ctx(ctx, ctx + 1);
    end
    start_ctx(1, 2);
    go(1);

    // Preempted, from the same inputs
    for (int bank = 0; bank < 4; bank++) fill_bank(bank, 0, span - 1, inputs[bank]);
    write_table(0);
    stop = 0;
    fork
      begin
        run_task(finished);
        stop = 1;
      end
      if ($test$plusargs("halt_preempt")) halt_resume(stop);
    join
    if (!finished) return;
    snapshot(preempted_banks);
    read_results(0);

    differ = 0;
    for (int bank = 0; bank < 4; bank++) begin
      for (int n = 0; n < span; n++) differ += preempted_banks[bank][n] != alone_banks[bank][n];
    end
    ak_tb_log::check(differ == 0, $sformatf("preempt: %0d bank words differ from the run alone", differ));
    for (int n = 0; n < alone_results.size(); n++) begin
      ak_tb_log::check(results[0][n] == alone_results[n], $sformatf(
                       "preempt: job %0d result word %0d is 0x%08h, alone 0x%08h", n / 3, n % 3,
                       results[0][n], alone_results[n]));
    end
    ak_tb_log::check(sums[0] == alone_sum, $sformatf("preempt: checksum 0x%08h, alone 0x%08h",
                                                     sums[0], alone_sum));

    // Competitors stop, then every bank against the model
    for (int ctx = 2; ctx <= 3; ctx++) env.apb.poke(region(ctx, W_COUNT), 32'h0);
    env.wait_cycles(600);
    for (int timer = 0; timer < 2; timer++) env.apb.poke(20'h2_0800 + ADDR_W'(16 * timer), 32'h0);
    env.apb.poke(region(1, W_FLAGS), FLAG_YIELD);
    wait_ctx(1, ST_DONE, 4000, finished);
    env.apb.peek(region(1, W_PASSES), data);
    ak_tb_log::info($sformatf("preempt: group 2 ran its table %0d times", data));
    for (int bank = 0; bank < 8; bank++) compare_bank(bank, 0, span - 1);
  endtask

endclass

// ===========================================================================
// DMA
// ===========================================================================

// ctx 0 (group 1, banks 0 and 1) and ctx 1 (group 2, banks 2 and 3) each
// run a table of DMA moves, system memory to bank and bank to system
// memory in turn, in system memory windows of their own that hold random
// words in the AXI memory and the model alike. Every move completes DONE
// with N in result word 0, and banks and windows match the model at the
// end. AXI backpressure and latency come from the +axi_* knobs. With
// +dma_error a SLVERR on ctx 1's first move aborts group 2 alone. With
// +dma_kill ctx 1's first move fills bank 2 from system memory and GRP_CMD
// aborts group 2 once the move has written part of the bank.
class ak_test_dma extends ak_test_jobs;

  localparam bit [31:0] WINDOW_BASE  = 32'h4000_0000;
  localparam int        WINDOW_BYTES = 32'h4000;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  static function bit [31:0] window(int ctx);
    return WINDOW_BASE + 32'(ctx) * 32'h0001_0000;
  endfunction

  function void fill_window(int ctx);
    for (int beat = 0; beat < WINDOW_BYTES / 16; beat++) begin
      bit [31:0]  addr = window(ctx) + 32'(16 * beat);
      bit [127:0] data = {$urandom, $urandom, $urandom, $urandom};
      env.axi.mem[addr[31:4]] = data;
`ifdef AK_TB_MODEL
      for (int lane = 0; lane < 4; lane++) ak_model_sysmem_write(addr + 32'(4 * lane), data[32 * lane +: 32]);
`endif
    end
`ifdef AK_TB_MODEL
    ak_model_sysmem_region(window(ctx), WINDOW_BYTES);
`endif
  endfunction

  // A move of 1 to 1,024 words at a random beat of the window, to or from
  // a random place in one of the context's banks
  function void add_move(int ctx, int bank, bit to_bank);
    int count = 1 + $urandom_range($urandom_range(3) == 0 ? 1023 : 255);
    int base  = $urandom_range(BANK_WORDS - count);
    int beat  = $urandom_range(WINDOW_BYTES / 16 - (count + 3) / 4);
    add_job(ctx, desc0(base, 0, count), desc1(0, 1023, bank, 0, to_bank), 32'h0, 32'h0, 32'h0, 32'h0,
            window(ctx) + 32'(16 * beat), 0, UNIT_DMA);
  endfunction

  virtual task body();
    bit        reached;
    int        moves = 8;
    bit        error = $test$plusargs("dma_error");
    bit        kill = $test$plusargs("dma_kill");
    void'($value$plusargs("moves=%d", moves));
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    for (int bank = 0; bank < 4; bank++) fill_random(bank);
    for (int ctx = 0; ctx < 2; ctx++) begin
      fill_window(ctx);
      for (int n = 0; n < moves; n++) begin
        if (kill && ctx == 1 && n == 0) begin
          add_job(1, desc0(0, 0, BANK_WORDS), desc1(0, 1023, 2, 0, 1), 32'h0, 32'h0, 32'h0, 32'h0, window(1), 0,
                  UNIT_DMA);
        end else begin
          add_move(ctx, 2 * ctx + $urandom_range(1), n % 2 == 0);
        end
      end
      banks[ctx] = 16'h3 << (2 * ctx);
      flags[ctx] = FLAG_YIELD;
      write_table(ctx);
    end
    // +dma_error: the first beat of ctx 1's first move, a read of system
    // memory, answers SLVERR. The AXI memory answers a whole burst by its
    // start address, so the error is placed where a burst is known to start.
    if (error) begin
      int        count = int'(jobs_table[1][0][31:21]);
      bit [31:0] addr  = jobs_table[1][6];
      env.apb.poke(region(1, W_RESULT), 32'h0);
      env.axi.set_error_window(addr, addr + 32'd15, 2'b10);
`ifdef AK_TB_MODEL
      ak_model_sysmem_error(addr);
`endif
      ak_tb_log::info($sformatf("dma: SLVERR at 0x%08h in ctx 1 move 0 of %0d words", addr, count));
    end
    if (kill) env.apb.poke(region(1, W_RESULT), 32'h0);
    for (int ctx = 0; ctx < 2; ctx++) start_ctx(ctx, ctx + 1);
    for (int ctx = 0; ctx < 2; ctx++) go(ctx);
    if (kill) kill_move();

    // The owner alone is aborted, with cause DMA, and its move completes
    // ABORTED; ctx 0 runs on
    if (error) begin
      bit [31:0] data;
      // Wait on the AXI memory, not on the registers, because the model
      // counts the abort a few cycles before the register shows it
      for (int n = 0; n < 2000 && env.axi.error_responses == 0; n++) env.wait_cycles(32);
      ak_tb_log::check(env.axi.error_responses == 1, $sformatf(
                       "dma: %0d error responses, expected 1", env.axi.error_responses));
      env.wait_cycles(200);
      env.apb.peek(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_ABORTS), data);
      ak_tb_log::check(data == 1, $sformatf("dma: group 2 aborts %0d, expected 1", data));
      env.apb.poll(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_STATUS), 32'h2, 32'h0, 50, reached);
      env.apb.peek(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_STATUS), data);
      ak_tb_log::check(data[18:16] == 3'(AC_DMA), $sformatf(
                       "dma: group 2 GRP_STATUS 0x%08h, expected cause DMA", data));
    end
    for (int ctx = 0; ctx < (error || kill ? 1 : 2); ctx++) begin
      wait_ctx(ctx, ST_DONE, 8000, reached);
      if (!reached) return;
      read_results(ctx);
      for (int n = 0; n < moves; n++) begin
        bit [31:0] status = results[ctx][3 * n];
        int        count  = int'(jobs_table[ctx][8 * n][31:21]);
        ak_tb_log::check(status[31] && status[2:0] == 3'(UNIT_DMA) && status_of(status) == CST_DONE,
                         $sformatf("dma: ctx %0d move %0d status word 0x%08h", ctx, n, status));
        ak_tb_log::check(results[ctx][3 * n + 1] == 32'(count == 0 ? 1024 : count), $sformatf(
                         "dma: ctx %0d move %0d result word 0 is %0d, count %0d", ctx, n,
                         results[ctx][3 * n + 1], count == 0 ? 1024 : count));
      end
    end

    if (error) begin
      bit [31:0] data;
      read_expect(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), 32'h0, "dma: group 1 aborts");
      env.wait_cycles(200);
      env.apb.peek(region(1, W_RESULT), data);
      ak_tb_log::check(data == 32'h0 || (data[31] && status_of(data) == CST_ABORTED), $sformatf(
                       "dma: ctx 1 move 0 status word 0x%08h, expected ABORTED or none", data));
    end

    // Banks and windows against the model
    for (int bank = 0; bank < 4; bank++) begin
      if (kill && bank == 2) compare_killed_bank(bank);
      else compare_bank(bank);
    end
    for (int ctx = 0; ctx < 2; ctx++) begin
      int differ = 0;
      for (int word = 0; word < WINDOW_BYTES / 4; word++) begin
        bit [31:0]  addr = window(ctx) + 32'(4 * word);
        bit [127:0] beat = env.axi.read_beat(addr);
`ifdef AK_TB_MODEL
        differ += beat[32 * (word % 4) +: 32] != ak_model_sysmem_read(addr);
`else
        differ += 1;
`endif
      end
      ak_tb_log::check(differ == 0, $sformatf("dma: %0d words of the window of ctx %0d differ from the model",
                                              differ, ctx));
    end
  endtask

  // Waits until the move has written word 64 of bank 2, then aborts group 2
  // while later beats are still on their way
  task kill_move();
    bit [31:0] data;
    bit [31:0] fresh;
    bit        reached = 0;
`ifdef AK_TB_MODEL
    fresh = ak_model_sysmem_read(window(1) + 32'd256);
`else
    fresh = '0;
`endif
    for (int n = 0; n < 4000 && !reached; n++) begin
      env.apb.peek(ak_tb_regs::bank_word(2, 64), data);
      reached = data == fresh;
    end
    ak_tb_log::check(reached, "dma: the move into bank 2 never reached word 64");
    env.apb.poke(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_CMD), 32'h4);
    env.wait_cycles(400);
    env.apb.peek(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_ABORTS), data);
    ak_tb_log::check(data == 1, $sformatf("dma: group 2 aborts %0d, expected 1", data));
    env.apb.peek(region(1, W_RESULT), data);
    ak_tb_log::check(data == 32'h0, $sformatf("dma: killed move completed with status word 0x%08h", data));
  endtask

  // Words of the killed move are unknown in the model and hold either the
  // old word or the system memory word; every other word must match
  task compare_killed_bank(int bank);
    bit [31:0] data;
    bit [31:0] fresh;
    int        unknown = 0;
    int        moved = 0;
    int        bad = 0;
    for (int n = 0; n < BANK_WORDS; n++) begin
      bit [31:0] old = env.model.read_word(ak_tb_regs::bank_word(bank, n));
      env.apb.peek(ak_tb_regs::bank_word(bank, n), data);
`ifdef AK_TB_MODEL
      fresh = ak_model_sysmem_read(window(1) + 32'(4 * n));
`else
      fresh = '0;
`endif
      if (env.model.word_known(ak_tb_regs::bank_word(bank, n))) begin
        bad += data != old;
      end else begin
        unknown++;
        moved += data == fresh && fresh != old;
        bad += data != old && data != fresh;
      end
    end
    ak_tb_log::info($sformatf("dma: bank %0d after the kill, %0d words unknown, %0d of them moved",
                              bank, unknown, moved));
    ak_tb_log::check(env.model.active && bad == 0, $sformatf(
                     "dma: %0d words of bank %0d are neither the model's nor the moved word", bad, bank));
    ak_tb_log::check(moved > 0 && moved < unknown, $sformatf(
                     "dma: the kill did not land inside the move (%0d of %0d words moved)", moved, unknown));
  endtask

endclass

// ===========================================================================
// Scheduler
// ===========================================================================

// dv/tests/cases/fw/sched.c on up to eight contexts, one group each. Phases:
// a deadline miss that aborts its group alone, picks decided by deadline,
// period class and priority, timer wake-ups with posts between contexts,
// and the cycle and slack counters read over APB.
class ak_test_sched extends ak_tb_test;

  localparam bit [ADDR_W-1:0] REGION_BASE = 20'h1_0400;
  localparam bit [ADDR_W-1:0] LOG_BASE    = 20'h1_0C00;
  localparam int              W_COUNT     = 0;
  localparam int              W_FLAGS     = 1;
  localparam int              W_STATE     = 2;
  localparam int              W_START     = 3;
  localparam int              W_MASK      = 4;
  localparam int              W_TARGET    = 5;
  localparam int              W_DONE      = 6;
  localparam int              W_STAMP     = 8;

  localparam bit [31:0]       FLAG_LOG      = 32'h1;
  localparam bit [31:0]       FLAG_POST     = 32'h2;
  localparam bit [31:0]       FLAG_NO_YIELD = 32'h4;

  localparam bit [31:0]       EV_SW_MASK    = 32'h80;
  localparam bit [31:0]       EV_TIMER_MASK = 32'h100;

  localparam int              PICK_ROUNDS   = 6;
  localparam int              TIMER_ROUNDS  = 12;

  bit     loaded;
  longint time_offset;

  // +exact_counts holds GRP_MIN_SLACK and CTX_CYCLES to their exact values
  bit     exact_counts;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  static function bit [ADDR_W-1:0] region(int ctx, int word);
    return REGION_BASE + ADDR_W'(ctx * 32'h100 + 4 * word);
  endfunction

  task setup(int ctx, int group, bit [31:0] count, bit [31:0] flags, bit [31:0] start_mask,
             bit [31:0] loop_mask, int target = 0);
    env.apb.poke(region(ctx, W_COUNT), count);
    env.apb.poke(region(ctx, W_FLAGS), flags);
    env.apb.poke(region(ctx, W_STATE), ST_BOOT);
    env.apb.poke(region(ctx, W_START), start_mask);
    env.apb.poke(region(ctx, W_MASK), loop_mask);
    env.apb.poke(region(ctx, W_TARGET), 32'(target));
    env.apb.poke(region(ctx, W_DONE), 32'h0);
    env.apb.boot_ctx(ctx, 32'(ITCM_BASE), FW_STACK - 32'(ctx * 32'h100), group);
  endtask

  task group_sched(int group, int period_class, int rank);
    env.apb.poke(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_SCHED),
                 32'(period_class) | (32'(rank) << 4));
  endtask

  task arm(int group, bit [31:0] deadline);
    env.apb.poke(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_DEADLINE), deadline);
    env.apb.poke(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_CMD), 32'h1);
  endtask

  task wait_state_of(int ctx, bit [31:0] state, int max_reads, output bit reached);
    bit [31:0] data;
    reached = 0;
    for (int n = 0; n < max_reads && !reached; n++) begin
      env.apb.peek(region(ctx, W_STATE), data);
      reached = data == state;
      if (!reached) env.wait_cycles(32);
    end
    if (!reached) begin
      ak_tb_log::error($sformatf("sched: ctx %0d did not reach state %0d", ctx, state));
      report_state();
    end
  endtask

  // Waits until the trace has shown count restarts since the test began
  task wait_restarts(int count, int first, output bit seen);
    seen = 0;
    for (int n = 0; n < 2000 && !seen; n++) begin
      env.wait_cycles(16);
      seen = env.sb.aborts_restarted >= first + count;
    end
    env.wait_cycles(64);
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  // Group 6 arms a short deadline and never finishes, so the watchdog must
  // abort it alone with cause MISS
  task deadline_miss(int first_restart);
    bit        seen;
    bit [31:0] data;
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, 32'h3);
    group_sched(6, 0, 0);
    arm(6, 32'd3000);
    setup(5, 6, 32'h00FF_FFFF, 0, 0, 0);
    wait_restarts(1, first_restart, seen);
    ak_tb_log::check(seen, "sched: deadline miss of group 6 did not abort it");
    read_expect(ak_tb_regs::grp_reg(6, ak_tb_regs::GRP_MISSES), 32'h1, "sched: group 6 misses");
    read_expect(ak_tb_regs::grp_reg(6, ak_tb_regs::GRP_ABORTS), 32'h1, "sched: group 6 aborts");
    env.apb.peek(ak_tb_regs::grp_reg(6, ak_tb_regs::GRP_STATUS), data);
    ak_tb_log::check(data[18:16] == 3'(AC_MISS) && !data[0] && data[11:8] == 4'd1, $sformatf(
                     "sched: group 6 GRP_STATUS 0x%08h, expected cause MISS, unarmed, epoch 1", data));
    env.apb.peek(ak_tb_regs::IRQ_STATUS, data);
    ak_tb_log::check(data[IRQ_MISS] && data[IRQ_ABORT] && env.trc_vif.irq === 1'b1, $sformatf(
                     "sched: IRQ_STATUS 0x%08h, o_irq %b after the miss", data, env.trc_vif.irq));
    env.apb.peek(ak_tb_regs::ctx_reg(5, ak_tb_regs::CTX_STATUS), data);
    ak_tb_log::check(data[2:0] == 3'(CS_WAITING), $sformatf(
                     "sched: ctx 5 CTX_STATUS 0x%08h after its abort, expected WAITING", data));
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h3);
    env.apb.peek(ak_tb_regs::IRQ_STATUS, data);
    ak_tb_log::check(!data[IRQ_MISS] && !data[IRQ_ABORT], $sformatf(
                     "sched: IRQ_STATUS 0x%08h after clearing MISS and ABORT", data));
    ak_tb_log::check(env.trc_vif.irq === 1'b0, "sched: o_irq still high after the clear");
  endtask

  // Five contexts, released together by one POST write, log their turns.
  // The yielding context competes, so each runs all its rounds before the
  // next in rank: armed groups by deadline, then class, then priority.
  task picks();
    int        order[5] = '{0, 1, 4, 3, 2};
    bit [31:0] deadline[3];
    bit        reached;
    bit [31:0] data;
    bit [31:0] count;

    env.apb.poke(LOG_BASE, 32'h0);
    group_sched(1, 7, 0);
    group_sched(2, 0, 7);
    group_sched(3, 1, 0);
    group_sched(4, 1, 5);
    group_sched(5, 0, 0);
    arm(1, 32'd200000);
    arm(2, 32'd300000);
    env.apb.peek(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABS), deadline[1]);
    env.apb.peek(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_ABS), deadline[2]);
    for (int ctx = 0; ctx < 5; ctx++) begin
      setup(ctx, ctx + 1, PICK_ROUNDS, FLAG_LOG, EV_SW_MASK, 0);
    end
    for (int ctx = 0; ctx < 5; ctx++) wait_state_of(ctx, ST_READY, 100, reached);
    env.wait_cycles(32);
    env.apb.poke(ak_tb_regs::POST, 32'h1F);
    for (int ctx = 0; ctx < 5; ctx++) wait_state_of(ctx, ST_DONE, 400, reached);

    env.apb.peek(LOG_BASE, count);
    ak_tb_log::check(count == 5 * PICK_ROUNDS, $sformatf("sched: %0d turns logged", count));
    for (int n = 0; n < 5 * PICK_ROUNDS; n++) begin
      env.apb.peek(LOG_BASE + ADDR_W'(4 * (n + 1)), data);
      ak_tb_log::check(data == 32'(order[n / PICK_ROUNDS]), $sformatf(
                       "sched: turn %0d went to ctx %0d, expected ctx %0d", n, data,
                       order[n / PICK_ROUNDS]));
    end

    // done disarmed groups 1 and 2 with their slack recorded: the absolute
    // deadline less TIME at the retire of done (ctx 0 and 1), within the
    // two cycles by which the document leaves the sampling edge open
    env.apb.peek(ak_tb_regs::TIME, data);
    time_offset = longint'(data) - env.retire_mon.since_reset;
    for (int group = 1; group <= 2; group++) begin
      bit [31:0] slack;
      longint    expected;
      env.apb.peek(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_STATUS), data);
      ak_tb_log::check(!data[0], $sformatf("sched: group %0d still armed after done", group));
      env.apb.peek(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_MIN_SLACK), slack);
      expected = longint'(deadline[group]) - (env.retire_mon.done_at[group - 1] + time_offset);
      ak_tb_log::info($sformatf("sched: group %0d GRP_MIN_SLACK %0d, from the done record %0d", group,
                                $signed(slack), expected));
      ak_tb_log::check($signed(slack) > 0 && slack < (group == 1 ? 200000 : 300000) &&
                       (!exact_counts || (longint'($signed(slack)) >= expected - 2 &&
                                          longint'($signed(slack)) <= expected + 2)),
                       $sformatf("sched: group %0d GRP_MIN_SLACK %0d, deadline %0d less done at TIME %0d is %0d",
                                 group, $signed(slack), deadline[group],
                                 env.retire_mon.done_at[group - 1] + time_offset, expected));
    end
    for (int group = 3; group <= 5; group++) begin
      read_expect(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_MIN_SLACK), 32'h7FFF_FFFF,
                  "sched: slack of an unarmed group");
    end
  endtask

  // ctx 6 waits on periodic timer 0 and posts ctx 7 each time; the wake-ups
  // must follow the period
  task timers(int period);
    bit        reached;
    bit [31:0] stamp[2][TIMER_ROUNDS];
    bit [31:0] data;

    setup(7, 8, TIMER_ROUNDS, 0, 0, EV_SW_MASK);
    setup(6, 7, TIMER_ROUNDS, FLAG_POST, 0, EV_TIMER_MASK, 7);
    wait_state_of(6, ST_READY, 100, reached);
    env.apb.poke(20'h2_0804, 32'(period));
    env.apb.poke(20'h2_0800, 32'h3 | (32'd7 << 8));
    wait_state_of(6, ST_DONE, 100 + TIMER_ROUNDS * period / 16, reached);
    wait_state_of(7, ST_DONE, 100, reached);
    env.apb.poke(20'h2_0800, 32'h0);
    for (int ctx = 6; ctx <= 7; ctx++) begin
      for (int n = 0; n < TIMER_ROUNDS; n++) env.apb.peek(region(ctx, W_STAMP + n), stamp[ctx - 6][n]);
    end
    for (int n = 1; n < TIMER_ROUNDS; n++) begin
      int gap = int'(stamp[0][n] - stamp[0][n - 1]);
      ak_tb_log::check(gap == period, $sformatf("sched: timer wake-up %0d after %0d cycles, period %0d",
                                                n, gap, period));
    end
    for (int n = 0; n < TIMER_ROUNDS; n++) begin
      int lag = int'(stamp[1][n] - stamp[0][n]);
      ak_tb_log::check(lag > 0 && lag < 64, $sformatf("sched: posted ctx 7 woke %0d cycles after ctx 6",
                                                      lag));
    end

    // One-shot: counts down, expires once and clears ENABLE
    env.apb.poke(20'h2_0814, 32'd400);
    env.apb.poke(20'h2_0810, 32'h1 | (32'd9 << 8));
    env.apb.peek(20'h2_0818, data);
    ak_tb_log::check(data > 0 && data < 400, $sformatf("sched: one-shot TMR_COUNT %0d", data));
    env.wait_cycles(420);
    env.apb.peek(20'h2_0810, data);
    ak_tb_log::check(data[0] == 1'b0, $sformatf("sched: one-shot TMR_CTRL 0x%08h after expiry", data));
  endtask

  // ctx 3, parked after its picks, is halted and started again to spin
  // without yielding as the only runnable context: its CTX_CYCLES grows by
  // exactly the cycles between two reads, a parked context's count stands
  // still, and once ctx 3 is HALTED its count stands still too
  task running_count();
    bit [31:0] first, second, parked_first, parked_second;
    longint    first_at, second_at;
    bit        reached;
    env.apb.poke(ak_tb_regs::ctx_reg(3, ak_tb_regs::CTX_CTRL), 32'h2);
    setup(3, 4, 32'h00FF_FFFF, FLAG_NO_YIELD, 0, 0);
    wait_state_of(3, ST_READY, 100, reached);
    env.wait_cycles(40);
    env.apb.peek(ak_tb_regs::ctx_reg(3, ak_tb_regs::CTX_CYCLES), first);
    first_at = longint'(env.sys.cycle);
    env.apb.peek(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_CYCLES), parked_first);
    env.wait_cycles(100 + $urandom_range(400));
    env.apb.peek(ak_tb_regs::ctx_reg(3, ak_tb_regs::CTX_CYCLES), second);
    second_at = longint'(env.sys.cycle);
    env.apb.peek(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_CYCLES), parked_second);
    ak_tb_log::info($sformatf("sched: running ctx 3 counted %0d cycles in %0d, parked ctx 0 %0d",
                              second - first, second_at - first_at, parked_second - parked_first));
    ak_tb_log::check(longint'(second - first) == second_at - first_at, $sformatf(
                     "sched: running ctx 3 counted %0d cycles in %0d", second - first, second_at - first_at));
    ak_tb_log::check(parked_second == parked_first, $sformatf(
                     "sched: parked ctx 0 counted %0d cycles", parked_second - parked_first));
    env.apb.poke(ak_tb_regs::ctx_reg(3, ak_tb_regs::CTX_CTRL), 32'h2);
    env.wait_cycles(20);
    env.apb.peek(ak_tb_regs::ctx_reg(3, ak_tb_regs::CTX_CYCLES), first);
    env.wait_cycles(50 + $urandom_range(100));
    env.apb.peek(ak_tb_regs::ctx_reg(3, ak_tb_regs::CTX_CYCLES), second);
    ak_tb_log::check(second == first, $sformatf("sched: HALTED ctx 3 counted %0d cycles", second - first));
  endtask

  // Cycle counters: every context that ran counted, idle ones did not, and
  // a write sets the count
  task counters(longint elapsed);
    bit [31:0] cycles;
    longint    sum = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_CYCLES), cycles);
      ak_tb_log::check(cycles > 0, $sformatf("sched: ctx %0d CTX_CYCLES zero after it ran", ctx));
      sum += cycles;
    end
    ak_tb_log::check(sum <= elapsed, $sformatf("sched: %0d cycles counted in %0d elapsed", sum, elapsed));
    env.apb.poke(ak_tb_regs::ctx_reg(3, ak_tb_regs::CTX_CYCLES), 32'd12345);
    read_expect(ak_tb_regs::ctx_reg(3, ak_tb_regs::CTX_CYCLES), 32'd12345, "sched: CTX_CYCLES written");
  endtask

  virtual task body();
    bit        ok;
    longint    start;
    int        first_restart = env.sb.aborts_restarted;

    exact_counts = $test$plusargs("exact_counts");
    env.sb.set_live(RGN_DTCM, 1);
    env.reset(4);
    start = longint'(env.sys.cycle);
    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "sched.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "sched.dtcm.hex"), ok);
    if (!ok) return;
    deadline_miss(first_restart);
    picks();
    timers(300 + $urandom_range(300));
    if (exact_counts) running_count();
    counters(longint'(env.sys.cycle) - start);
    for (int group = 1; group <= 5; group++) begin
      read_expect(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_ABORTS), 32'h0, "sched: aborts");
    end
  endtask

endclass

// ===========================================================================
// Run control, breakpoints and interrupts
// ===========================================================================

// sched.c loops on ctx 0 and 1, each woken by its own periodic timer so
// that neither holds the controller, while APB halts, resumes and steps
// them, sets the four breakpoints with and without a context match, and
// drives the interrupt registers. Breakpoint PCs are taken from the retire
// trace of the loop.
class ak_test_run_control extends ak_test_sched;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task ctx_ctrl(int ctx, bit [31:0] command);
    env.apb.poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_CTRL), command);
  endtask

  task expect_state(int ctx, ctx_state_e state, string what);
    bit [31:0] data;
    env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), data);
    ak_tb_log::check(data[2:0] == 3'(state), $sformatf("run control: %s: ctx %0d CTX_STATUS 0x%08h, expected %s",
                                                       what, ctx, data, state.name()));
  endtask

  task wait_halted(int ctx, int max_reads, output bit halted);
    bit [31:0] data;
    halted = 0;
    for (int n = 0; n < max_reads && !halted; n++) begin
      env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), data);
      halted = data[2:0] == 3'(CS_HALTED);
      if (!halted) env.wait_cycles(8);
    end
  endtask

  task set_bp(int k, bit [31:0] pc, bit enable, bit match = 0, int ctx = 0);
    env.apb.poke(20'h2_0300 + ADDR_W'(16 * k), pc);
    env.apb.poke(20'h2_0304 + ADDR_W'(16 * k), 32'(enable) | (32'(match) << 1) | (32'(ctx) << 4));
  endtask

  // HALT of a looping context while it waits with its timer far from
  // expiry, so that the model and the design agree that it is not running.
  // With +halt_running the HALT lands at a random point instead.
  task halt_quiet(int ctx);
    bit [31:0] status;
    bit [31:0] count;
    for (int n = 0; n < 200 && !$test$plusargs("halt_running"); n++) begin
      env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), status);
      env.apb.peek(20'h2_0808 + ADDR_W'(16 * ctx), count);
      if (status[2:0] == 3'(CS_WAITING) && count > 30) break;
    end
    ctx_ctrl(ctx, 32'h2);
  endtask

  // Halt, resume and +steps single steps (five by default) of a looping
  // context
  task halt_step(int ctx);
    bit          halted;
    int unsigned retired_before;
    bit [31:0]   data;
    int          steps = 5;

    void'($value$plusargs("steps=%d", steps));
    halt_quiet(ctx);
    wait_halted(ctx, 50, halted);
    ak_tb_log::check(halted, $sformatf("run control: ctx %0d not HALTED after HALT", ctx));
    env.wait_cycles(64);
    retired_before = env.retire_mon.retired[ctx];
    env.wait_cycles(64);
    ak_tb_log::check(env.retire_mon.retired[ctx] == retired_before, $sformatf(
                     "run control: HALTED ctx %0d retired %0d instructions", ctx,
                     env.retire_mon.retired[ctx] - retired_before));
    for (int step = 0; step < steps; step++) begin
      retired_before = env.retire_mon.retired[ctx];
      ctx_ctrl(ctx, 32'h8);
      wait_halted(ctx, 50, halted);
      env.wait_cycles(16);
      ak_tb_log::check(halted && env.retire_mon.retired[ctx] == retired_before + 1, $sformatf(
                       "run control: step %0d of ctx %0d retired %0d instructions and left it %s",
                       step, ctx, env.retire_mon.retired[ctx] - retired_before, halted ? "HALTED" : "running"));
    end
    env.apb.peek(ak_tb_regs::IRQ_STATUS, data);
    ak_tb_log::check(data[IRQ_DEBUG], $sformatf("run control: IRQ_STATUS 0x%08h without DEBUG", data));
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h1 << IRQ_DEBUG);
    ctx_ctrl(ctx, 32'h4);
    retired_before = env.retire_mon.retired[ctx];
    env.wait_cycles(200);
    ak_tb_log::check(env.retire_mon.retired[ctx] > retired_before, $sformatf(
                     "run control: ctx %0d did not run after RESUME", ctx));
  endtask

  // Breakpoint k on a PC of the loop, with or without a context match. It
  // is written while both contexts are halted, because the specification
  // does not say which instructions in flight a breakpoint write still
  // meets, and disabled before RESUME, because it does not say whether a
  // resumed context stops again at the same PC.
  task breakpoint(int k, bit match);
    bit          halted[2];
    bit [31:0]   pc = env.retire_mon.last_pc[0];
    int unsigned retired_before;

    for (int ctx = 0; ctx < 2; ctx++) begin
      halt_quiet(ctx);
      wait_halted(ctx, 50, halted[ctx]);
    end
    set_bp(k, pc, 1, match, 1);
    for (int ctx = 0; ctx < 2; ctx++) ctx_ctrl(ctx, 32'h4);
    halted = '{0, 0};
    wait_halted(1, 100, halted[1]);
    if (!match) wait_halted(0, 100, halted[0]);
    ak_tb_log::check(halted[1], $sformatf("run control: breakpoint %0d at 0x%05h did not halt ctx 1", k, pc));
    if (match) begin
      retired_before = env.retire_mon.retired[0];
      env.wait_cycles(300);
      ak_tb_log::check(env.retire_mon.retired[0] > retired_before, $sformatf(
                       "run control: breakpoint %0d with a match on ctx 1 stopped ctx 0", k));
    end else begin
      ak_tb_log::check(halted[0], $sformatf("run control: breakpoint %0d at 0x%05h did not halt ctx 0",
                                            k, pc));
    end
    set_bp(k, pc, 0);
    ctx_ctrl(1, 32'h4);
    if (!match) ctx_ctrl(0, 32'h4);
  endtask

  // SWIRQ through IRQ_SET, the level of o_irq with and without its enable,
  // and the W1C clear
  task interrupts();
    bit [31:0] data;
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, 32'h0);
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h3F);
    env.apb.poke(ak_tb_regs::IRQ_SET, 32'h1 << IRQ_SWIRQ);
    env.apb.peek(ak_tb_regs::IRQ_STATUS, data);
    ak_tb_log::check(data[IRQ_SWIRQ], $sformatf("irq: IRQ_STATUS 0x%08h after IRQ_SET", data));
    ak_tb_log::check(env.trc_vif.irq === 1'b0, "irq: o_irq high with the enable clear");
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, 32'h1 << IRQ_SWIRQ);
    env.wait_cycles(2);
    ak_tb_log::check(env.trc_vif.irq === 1'b1, "irq: o_irq low with SWIRQ set and enabled");
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h1 << IRQ_SWIRQ);
    env.wait_cycles(2);
    ak_tb_log::check(env.trc_vif.irq === 1'b0, "irq: o_irq high after the W1C clear");
    read_expect(ak_tb_regs::IRQ_SET, 32'h0, "irq: IRQ_SET reads zero");
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, 32'h1 << IRQ_DEBUG);
  endtask

  virtual task body();
    bit        ok;
    bit        halted;
    bit [31:0] data;
    int unsigned retired_before;

    env.sb.set_live(RGN_DTCM, 1);
    env.reset(4);
    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "sched.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "sched.dtcm.hex"), ok);
    if (!ok) return;
    interrupts();
    for (int ctx = 0; ctx < 2; ctx++) begin
      setup(ctx, ctx + 1, 32'h00FF_FFFF, 0, 0, EV_TIMER_MASK << ctx);
      env.apb.poke(20'h2_0804 + ADDR_W'(16 * ctx), ctx == 0 ? 32'd61 : 32'd67);
      env.apb.poke(20'h2_0800 + ADDR_W'(16 * ctx), 32'h3 | (32'(ctx + 1) << 8));
    end
    env.wait_cycles(400);

    halt_step(0);
    halt_step(1);
    for (int k = 0; k < 4; k++) begin
      env.wait_cycles(100);
      breakpoint(k, k % 2);
    end
    ak_tb_log::check(env.trc_vif.irq === 1'b1, "irq: o_irq low after breakpoints with DEBUG enabled");
    env.apb.poke(ak_tb_regs::IRQ_STATUS, 32'h1 << IRQ_DEBUG);

    // A waiting context halts at once, stays halted through its event, and
    // takes the event after RESUME
    setup(2, 3, 32'd2, 0, EV_SW_MASK, 0);
    wait_state_of(2, ST_READY, 100, ok);
    env.wait_cycles(100);
    expect_state(2, CS_WAITING, "before HALT");
    ctx_ctrl(2, 32'h2);
    expect_state(2, CS_HALTED, "HALT while waiting");
    env.apb.poke(ak_tb_regs::POST, 32'h4);
    env.wait_cycles(100);
    expect_state(2, CS_HALTED, "event posted while halted");
    ctx_ctrl(2, 32'h4);
    wait_state_of(2, ST_DONE, 200, ok);

    // Both looping contexts stop for the final checks
    for (int ctx = 0; ctx < 2; ctx++) halt_quiet(ctx);
    for (int ctx = 0; ctx < 2; ctx++) begin
      wait_halted(ctx, 50, halted);
      ak_tb_log::check(halted, $sformatf("run control: ctx %0d not HALTED at the end", ctx));
      env.apb.poke(20'h2_0800 + ADDR_W'(16 * ctx), 32'h0);
    end
  endtask

endclass

// ===========================================================================
// Front end
// ===========================================================================

// Channel 1 captures port 4 into bank 4 for group 1 with its detector on
// the same port, fed by noise, a burst too short to pass the dwell, a false
// packet, and two packets that carry a marker. dv/tests/cases/fw/dfe.c
// rejects the false detect by aborting its group, releases the first packet
// and holds the second, which runs the ring into overflow. ctx 1 of group 3
// keeps running throughout. Every fire, and the noise floor before the
// first packet, are predicted by a replica of the detector written from the
// unit document. The replica does not hold the estimate during a packet,
// because the ring's return is not seen at the ports, and its gate is
// therefore the stricter one.
class ak_test_dfe_detect extends ak_tb_test;

  localparam int PORT       = 4;
  localparam int BANK       = 4;
  localparam int CHANNEL    = 1;
  localparam int DELAY      = 16;
  localparam int WINDOW     = 16;
  localparam int NF_SHIFT   = 9;
  localparam int TH_HI      = 180;
  localparam int TH_LO      = 128;
  localparam int GATE       = 0;
  localparam int DWELL      = 40;
  localparam int PRE        = 100;
  localparam int WMARK      = 400;
  localparam int RING       = 1024;
  localparam bit [ADDR_W-1:0] ACCEPTS    = 20'h1_1F40;
  localparam bit [ADDR_W-1:0] REJECTS    = 20'h1_1F44;
  localparam bit [ADDR_W-1:0] TRIGS      = 20'h1_1F48;
  localparam bit [ADDR_W-1:0] BUSY_COUNT = 20'h1_1F80;
  localparam bit [ADDR_W-1:0] HOLD_AFTER = 20'h1_1F84;
  localparam bit [ADDR_W-1:0] NARROWBAND = 20'h1_1F88;
  localparam bit [ADDR_W-1:0] EARLY_REL  = 20'h1_1F8C;
  localparam int              FULL_PRE   = 1000;

  // With +narrowband group 3 runs its longest task, a correlation of 1,008
  // lags on CMAC0, over and over, and every packet arrives with the ring
  // nearly full of history (FULL_PRE), which the packet task releases up to
  // the trigger as soon as it sees DETECT
  bit narrowband;

  int        packet_start[$];
  int        expected_fires[$];
  longint    expected_nf;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function void push(int i_value, int q_value);
    env.samples.port[PORT].stim_i.push_back(12'(i_value));
    env.samples.port[PORT].stim_q.push_back(12'(q_value));
  endfunction

  // Roughly Gaussian noise of the given spread in LSBs
  function int noise_value(int spread);
    int sum = 0;
    for (int k = 0; k < 4; k++) sum += $urandom_range(2 * spread) - spread;
    return sum / 2;
  endfunction

  function void noise(int count, int spread = 40);
    for (int n = 0; n < count; n++) push(noise_value(spread), noise_value(spread));
  endfunction

  // A period of DELAY samples repeated, with light noise on top
  function void preamble(int count, int pattern_i[DELAY], int pattern_q[DELAY]);
    for (int n = 0; n < count; n++) begin
      push(pattern_i[n % DELAY] + noise_value(8), pattern_q[n % DELAY] + noise_value(8));
    end
  endfunction

  // Payload is kept well below the preamble, so that the noise floor after
  // a packet is back near the noise whether or not it was held during it,
  // and the power gate never decides a fire
  function void data(int count);
    for (int n = 0; n < count; n++) push($urandom_range(600) - 300, $urandom_range(600) - 300);
  endfunction

  function void build_stimulus();
    int pattern_i[DELAY];
    int pattern_q[DELAY];
    foreach (pattern_i[n]) begin
      pattern_i[n] = $urandom_range(2400) - 1200;
      pattern_q[n] = $urandom_range(2400) - 1200;
    end
    env.samples.port[PORT].clear();
    // The burst stays correlated for at most about 28 samples, against a
    // dwell of 40
    noise(1500);
    preamble(20, pattern_i, pattern_q);
    noise(600);
    packet_start.push_back(env.samples.port[PORT].stim_i.size());
    preamble(80, pattern_i, pattern_q);
    data(150);
    for (int packet = 0; packet < 2; packet++) begin
      noise(1200);
      packet_start.push_back(env.samples.port[PORT].stim_i.size());
      preamble(256, pattern_i, pattern_q);
      push(2047, -2048);
      data(300);
    end
    noise(1400);
  endfunction

  // ===========================================================================
  // Detector replica
  // ===========================================================================

  static function longint abs64(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Runs the detector of the unit document over the samples taken and
  // returns the noise floor after the last one; fires go to expected_fires
  function longint replica(int count);
    longint cr[$], ci[$], p[$];
    longint sum_cr = 0, sum_ci = 0, sum_p = 0;
    longint nf = 0;
    int     state = 0;
    int     dwell_count = 0;
    expected_fires.delete();
    for (int n = 0; n < count; n++) begin
      longint xi  = longint'($signed(env.samples.port[PORT].taken_i[n]));
      longint xq  = longint'($signed(env.samples.port[PORT].taken_q[n]));
      longint di  = n >= DELAY ? longint'($signed(env.samples.port[PORT].taken_i[n - DELAY])) : 0;
      longint dq  = n >= DELAY ? longint'($signed(env.samples.port[PORT].taken_q[n - DELAY])) : 0;
      longint greater, lesser, metric, nf_before;
      bit     hi, lo, gate;
      cr.push_back(xi * di + xq * dq);
      ci.push_back(xq * di - xi * dq);
      p.push_back(di * di + dq * dq);
      sum_cr += cr[n];
      sum_ci += ci[n];
      sum_p  += p[n];
      if (n >= WINDOW) begin
        sum_cr -= cr[n - WINDOW];
        sum_ci -= ci[n - WINDOW];
        sum_p  -= p[n - WINDOW];
      end
      greater = abs64(sum_cr) > abs64(sum_ci) ? abs64(sum_cr) : abs64(sum_ci);
      lesser  = abs64(sum_cr) > abs64(sum_ci) ? abs64(sum_ci) : abs64(sum_cr);
      metric = greater + lesser / 2;
      hi     = sum_p > 0 && 256 * metric >= TH_HI * sum_p;
      lo     = sum_p > 0 && 256 * metric >= TH_LO * sum_p;
      gate   = 16 * sum_p > GATE * nf;
      nf_before = nf;
      nf     = nf - (nf >> NF_SHIFT) + (sum_p >> NF_SHIFT);
      case (state)
        0: if (hi && gate) begin
          dwell_count = 1;
          if (dwell_count >= DWELL) begin
            expected_fires.push_back(n);
            state = 2;
            dwell_count = 0;
          end else state = 1;
        end
        1: if (lo && gate) begin
          dwell_count++;
          if (dwell_count >= DWELL) begin
            expected_fires.push_back(n);
            state = 2;
            dwell_count = 0;
          end
        end else begin
          state = 0;
          dwell_count = 0;
        end
        default: if (!lo) state = 0;
      endcase
    end
    return nf;
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  task cap_write(bit [7:0] offset, bit [31:0] value);
    env.samples.pause();
    env.apb.poke(ak_tb_regs::cap_reg(CHANNEL, offset), value);
    env.wait_cycles(16);
    env.samples.resume();
  endtask

  virtual task body();
    bit        ok;
    bit [31:0] data_word;
    bit [31:0] wr, fill, drop, stat, base, fires, nf, nf_held;
    int        taken;
    bit [31:0] busy_before;

    env.samples.group_of[PORT] = PORT;
    env.samples.period[PORT]   = env.cfg.sample_period;
    env.samples.enabled        = 0;
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    build_stimulus();

    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "dfe.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "dfe.dtcm.hex"), ok);
    if (!ok) return;
    env.apb.poke(ACCEPTS, 32'h0);
    env.apb.poke(REJECTS, 32'h0);
    env.apb.poke(BUSY_COUNT, 32'h0);
    env.apb.poke(HOLD_AFTER, 32'd2);
    narrowband = $test$plusargs("narrowband");
    env.apb.poke(NARROWBAND, 32'(narrowband));
    env.apb.poke(EARLY_REL, 32'(narrowband));
    if (narrowband) begin
      for (int bank = 8; bank <= 9; bank++) begin
        for (int n = 0; n < RING; n++) env.apb.poke(ak_tb_regs::bank_word(bank, n), $urandom);
      end
    end
    env.apb.poke(ak_tb_regs::IRQ_ENABLE, 32'h1 << IRQ_OVERFLOW);
    env.apb.poke(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    env.apb.poke(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_WAKE), 32'h1 << EV_DETECT1);
    env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, 1);
    env.apb.boot_ctx(1, 32'(ITCM_BASE), FW_STACK - 32'h100, 3);

    // Channel 1, armed before the first sample
    cap_write(ak_tb_regs::CAP_CFG, 32'h0000_0110);
    cap_write(ak_tb_regs::CAP_BANKS, 32'(BANK) << (4 * PORT));
    cap_write(ak_tb_regs::CAP_PRE, 32'(narrowband ? FULL_PRE : PRE));
    cap_write(ak_tb_regs::CAP_WMARK, 32'(WMARK));
    cap_write(8'h30, 32'(PORT) | 32'h10 | (32'(DELAY) << 8) | (32'(WINDOW) << 16) |
                     (32'(NF_SHIFT) << 24));
    cap_write(8'h34, 32'(TH_HI) | (32'(TH_LO) << 8) | (32'(GATE) << 16) | (32'(DWELL) << 24));
    env.apb.poke(ak_tb_regs::cap_reg(CHANNEL, ak_tb_regs::CAP_CTRL), 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(CHANNEL, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, ok);
    ak_tb_log::check(ok, "dfe: channel 1 not ARMED");
    if (!ok) return;
    env.wait_cycles(16);
    env.apb.peek(BUSY_COUNT, busy_before);
    env.samples.enabled = 1;

    // Noise floor before the first packet, against the replica
    while (env.samples.port[PORT].next < packet_start[0] - 50) env.wait_cycles(100);
    env.samples.pause();
    env.wait_cycles(16);
    expected_nf = replica(env.samples.taken(PORT));
    env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, 8'h38), nf);
    ak_tb_log::check(longint'(nf) == expected_nf, $sformatf("dfe: DET_NF %0d before the packets, replica %0d",
                                                            nf, expected_nf));
    env.samples.resume();

    // With +nf_hold the estimate is read twice while the held packet owns
    // the ring, and must not move
    if ($test$plusargs("nf_hold")) begin
      while (env.samples.port[PORT].next < packet_start[2] + 600) env.wait_cycles(100);
      env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, 8'h38), nf_held);
    end

    // Every sample played, then the counts with the strobes held
    while (env.samples.port[PORT].next < env.samples.port[PORT].stim_i.size()) env.wait_cycles(500);
    env.wait_cycles(200);
    env.samples.pause();
    env.wait_cycles(16);
    taken = env.samples.taken(PORT);
    void'(replica(taken));
    ak_tb_log::info($sformatf("dfe: %0d samples taken, replica fires at %p, packets start at %p", taken,
                              expected_fires, packet_start));
    if ($test$plusargs("nf_hold")) begin
      env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, 8'h38), nf);
      ak_tb_log::check(nf == nf_held, $sformatf(
                       "dfe: DET_NF moved from %0d to %0d while the packet held the ring", nf_held, nf));
    end

    // Fires: none on noise or the short burst, one on each packet
    env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, 8'h3C), fires);
    ak_tb_log::check(fires[31:16] == 16'(expected_fires.size()) && expected_fires.size() == 3,
                     $sformatf("dfe: DET_STAT 0x%08h, replica %0d fires, expected 3", fires,
                               expected_fires.size()));
    for (int n = 0; n < expected_fires.size() && n < 3; n++) begin
      ak_tb_log::check(expected_fires[n] > packet_start[n] &&
                       expected_fires[n] < packet_start[n] + DELAY + WINDOW + DWELL + 8, $sformatf(
                       "dfe: replica fire %0d at sample %0d, packet from %0d", n, expected_fires[n],
                       packet_start[n]));
      env.apb.peek(TRIGS + ADDR_W'(4 * n), data_word);
      ak_tb_log::check(int'(data_word) > expected_fires[n] && int'(data_word) <= expected_fires[n] + 3,
                       $sformatf("dfe: trigger %0d at index %0d, replica fired at sample %0d", n,
                                 data_word, expected_fires[n]));
    end

    // Firmware: one false detect rejected by its abort, two packets
    read_expect(REJECTS, 32'h1, "dfe: false detects rejected");
    read_expect(ACCEPTS, 32'h2, "dfe: packets accepted");
    read_expect(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), 32'h1, "dfe: group 1 aborts");
    env.apb.peek(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_STATUS), data_word);
    ak_tb_log::check(data_word[18:16] == 3'(AC_SW), $sformatf("dfe: group 1 GRP_STATUS 0x%08h", data_word));
    read_expect(ak_tb_regs::grp_reg(3, ak_tb_regs::GRP_ABORTS), 32'h0, "dfe: group 3 aborts");
    env.apb.peek(BUSY_COUNT, data_word);
    ak_tb_log::check(data_word > busy_before + (narrowband ? 2 : 100), $sformatf(
                     "dfe: group 3 counted %0d turns while packets came", data_word - busy_before));

    // The held packet ran the ring full: every sample is written or counted
    env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, ak_tb_regs::CAP_WRIDX), wr);
    env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, ak_tb_regs::CAP_FILL), fill);
    env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, ak_tb_regs::CAP_DROP), drop);
    env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, ak_tb_regs::CAP_STAT), stat);
    env.apb.peek(ak_tb_regs::cap_reg(CHANNEL, ak_tb_regs::CAP_REL), base);
    ak_tb_log::info($sformatf("dfe: WR %0d FILL %0d DROP %0d STAT 0x%03h BASE %0d", wr, fill, drop, stat,
                              base));
    ak_tb_log::check(int'(wr[15:0]) + int'(drop) == taken, $sformatf(
                     "dfe: %0d written and %0d dropped of %0d samples taken", wr[15:0], drop, taken));
    ak_tb_log::check(fill == RING && drop > 0 && stat[8] && stat[2:0] == 3'd4, $sformatf(
                     "dfe: FILL %0d, DROP %0d, CAP_STAT 0x%03h after the held packet", fill, drop, stat));
    env.apb.peek(TRIGS + 8, data_word);
    ak_tb_log::check(base[15:0] == 16'(data_word - (narrowband ? 0 : PRE)), $sformatf(
                     "dfe: BASE %0d, expected the held trigger %0d less %0d of history", base[15:0],
                     data_word, narrowband ? 0 : PRE));
    begin
      int bad = 0;
      for (int n = 0; n < RING; n++) begin
        int index = int'(base[15:0]) + n;
        bit [31:0] expected = {env.samples.port[PORT].taken_q[index], 4'h0,
                               env.samples.port[PORT].taken_i[index], 4'h0};
        env.apb.peek(ak_tb_regs::bank_word(BANK, index % RING), data_word);
        bad += data_word != expected;
      end
      ak_tb_log::check(bad == 0, $sformatf(
                       "dfe: %0d of the %0d ring words differ from the samples taken from BASE on", bad, RING));
    end
    env.apb.peek(ak_tb_regs::IRQ_STATUS, data_word);
    ak_tb_log::check(data_word[IRQ_OVERFLOW] && env.trc_vif.irq === 1'b1, $sformatf(
                     "dfe: IRQ_STATUS 0x%08h, o_irq %b after the overflow", data_word, env.trc_vif.irq));
    env.samples.resume();
  endtask

endclass

// AGC of channel 0 on port 0 with the detector decision off: loud, quiet,
// medium and loud noise move the mapped gain words down, up, not at all and
// down, with SETTLE samples ignored after each change. The words, the
// number of strobes and the noise floor are predicted by a replica written
// from the unit document.
class ak_test_dfe_agc extends ak_test_dfe_detect;

  localparam int AGC_PORT  = 0;
  localparam int AGC_STEP  = 3;
  localparam int SETTLE    = 20;
  localparam int AGC_HI    = 4_000_000;
  localparam int AGC_LO    = 2_000;
  localparam bit [3:0] MAP = 4'b0101;
  localparam bit [31:0] GAIN_START = 32'h1E1E_1E1E;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  function void push_agc(int spread, int count);
    for (int n = 0; n < count; n++) begin
      env.samples.port[AGC_PORT].stim_i.push_back(12'(noise_value(spread)));
      env.samples.port[AGC_PORT].stim_q.push_back(12'(noise_value(spread)));
    end
  endfunction

  // Gain words and number of changes after count samples
  function void agc_replica(int count, output bit [31:0] words, output int changes);
    longint p[$];
    longint sum_p = 0;
    int     settle = 0;
    words   = GAIN_START;
    changes = 0;
    for (int n = 0; n < count; n++) begin
      longint di = n >= DELAY ? longint'($signed(env.samples.port[AGC_PORT].taken_i[n - DELAY])) : 0;
      longint dq = n >= DELAY ? longint'($signed(env.samples.port[AGC_PORT].taken_q[n - DELAY])) : 0;
      bit [31:0] next = words;
      p.push_back(di * di + dq * dq);
      sum_p += p[n];
      if (n >= WINDOW) sum_p -= p[n - WINDOW];
      if (settle > 0) begin
        settle--;
        continue;
      end
      for (int k = 0; k < NUM_GAIN; k++) begin
        int word = int'(words[8 * k +: 6]);
        if (!MAP[k]) continue;
        if (sum_p > AGC_HI) word = word > AGC_STEP ? word - AGC_STEP : 0;
        else if (sum_p < AGC_LO) word = word + AGC_STEP < 63 ? word + AGC_STEP : 63;
        next[8 * k +: 6] = 6'(word);
      end
      if (next != words) begin
        words  = next;
        settle = SETTLE;
        changes++;
      end
    end
  endfunction

  virtual task body();
    bit          ok;
    bit [31:0]   words;
    bit [31:0]   data_word;
    int          changes;
    int unsigned strobes_before;

    env.samples.group_of[AGC_PORT] = AGC_PORT;
    env.samples.period[AGC_PORT]   = env.cfg.sample_period;
    env.samples.enabled            = 0;
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    env.samples.port[AGC_PORT].clear();
    push_agc(1500, 400);
    push_agc(5, 900);
    push_agc(300, 300);
    push_agc(1500, 200);

    env.apb.poke(ak_tb_regs::GAIN, GAIN_START);
    env.samples.pause();
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_CFG), 32'h0000_0101);
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_BANKS), 32'h0000_0000);
    env.apb.poke(ak_tb_regs::cap_reg(0, 8'h30), 32'(AGC_PORT) | (32'(DELAY) << 8) |
                                                (32'(WINDOW) << 16) | (32'(NF_SHIFT) << 24));
    env.apb.poke(20'h2_09A4, 32'(AGC_HI));
    env.apb.poke(20'h2_09A8, 32'(AGC_LO));
    env.apb.poke(20'h2_09A0, 32'h1 | (32'(MAP) << 4) | (32'(AGC_STEP) << 8) | (32'(SETTLE) << 16));
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_CTRL), 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, ok);
    ak_tb_log::check(ok, "agc: channel 0 not ARMED");
    if (!ok) return;
    env.wait_cycles(16);
    strobes_before = env.gain_mon.strobes;
    env.samples.resume();
    env.samples.enabled = 1;

    while (env.samples.port[AGC_PORT].next < env.samples.port[AGC_PORT].stim_i.size()) begin
      env.wait_cycles(500);
    end
    env.wait_cycles(200);
    env.samples.pause();
    env.wait_cycles(16);

    agc_replica(env.samples.taken(AGC_PORT), words, changes);
    ak_tb_log::info($sformatf("agc: %0d samples, replica words 0x%08h after %0d changes",
                              env.samples.taken(AGC_PORT), words, changes));
    read_expect(ak_tb_regs::GAIN, words, "agc: GAIN");
    ak_tb_log::check(env.gain_mon.strobes - strobes_before == changes, $sformatf(
                     "agc: %0d gain strobes, replica %0d changes", env.gain_mon.strobes - strobes_before,
                     changes));
    ak_tb_log::check(changes > 20, $sformatf("agc: only %0d gain changes in the run", changes));
    env.apb.peek(ak_tb_regs::cap_reg(0, 8'h3C), data_word);
    ak_tb_log::check(data_word[31:16] == 0, $sformatf("agc: DET_STAT 0x%08h with the decision off",
                                                      data_word));
    env.samples.resume();
  endtask

endclass

// ===========================================================================
// Corner cases
// ===========================================================================

// dv/tests/cases/fw/loops.S: ctx 0 ends an inner loop, an outer loop and a
// pair of loops sharing their end address with a yield, each after a post
// to ctx 1, which ranks first. Every yield must hand over and resume at the
// loop start while the count is above one.
class ak_test_loop_yield extends ak_tb_test;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit ok;

    env.sb.set_live(RGN_DTCM, 1);
    env.reset(4);
    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "loops.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "loops.dtcm.hex"), ok);
    if (!ok) return;
    for (int n = 0; n < 4; n++) env.apb.poke(20'h1_1F40 + ADDR_W'(4 * n), 32'h0);
    env.apb.poke(MBOX_STATE, ST_BOOT);
    env.apb.poke(ak_tb_regs::grp_reg(2, ak_tb_regs::GRP_SCHED), 32'h70);
    env.apb.boot_ctx(1, 32'(ITCM_BASE), FW_STACK - 32'h100, 2);
    env.wait_cycles(100);
    env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, 1);
    wait_state(ST_DONE, 200, ok);
    env.wait_cycles(100);
    read_expect(20'h1_1F40, 32'd12, "loops: inner body passes");
    read_expect(20'h1_1F44, 32'd4, "loops: outer body passes");
    read_expect(20'h1_1F48, 32'd6, "loops: passes of the pair with one end");
    read_expect(20'h1_1F4C, 32'd22, "loops: turns of ctx 1, one per yield");
    if (env.sb.need_model("commit-by-commit comparison")) begin
      ak_tb_log::check(env.sb.retire_checked == env.retire_mon.total(), $sformatf(
                       "loops: %0d of %0d commits compared", env.sb.retire_checked, env.retire_mon.total()));
    end
  endtask

endclass

// dv/tests/cases/fw/handover.c: group 1 writes bank 7 through a circular
// window across the bank edge and gives the bank to group 2 behind that
// job. Group 2 has already queued a circular read of the same window and
// reads both edge words with scalar loads, which must wait for the
// hand-over. Every word is predicted from the memory unit document.
class ak_test_handover_wrap extends ak_test_jobs;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit        ok;
    bit [31:0] data;

    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    env.reset(4);
    fill_random(5, 0, 511);
    fill_value(6, ONE, 0, 511);
    fill_random(7);
    fill_random(8, 0, 511);
    fill_value(9, ONE, 0, 511);
    foreach (known[b]) known[b] = b >= 5 && b <= 9;

    // Both jobs on the image, in ticket order
    ok = copy_in_image(desc0(100, 0, 200), desc1(0, 1023, 5, 0, 0), desc0(1010, 1, 200),
                       desc1(1000, 40, 7, 2, 1));
    ok &= copy_in_image(desc0(1020, 1, 300), desc1(1000, 40, 7, 2, 0), desc0(0, 0, 300),
                        desc1(0, 1023, 8, 0, 1));
    ak_tb_log::check(ok, "handover: a job of the test faults in the address sequences");

    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "handover.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "handover.dtcm.hex"), ok);
    if (!ok) return;
    env.apb.poke(20'h1_1F50, 32'h0);
    env.apb.boot_ctx(1, 32'(ITCM_BASE), FW_STACK - 32'h100, 2);
    env.wait_cycles(200);
    env.apb.boot_ctx(0, 32'(ITCM_BASE), FW_STACK, 1);
    env.apb.poll(20'h1_1F50, 32'h1, 32'h1, 300, ok);
    ak_tb_log::check(ok, "handover: group 2 did not finish");
    if (!ok) begin
      report_state();
      return;
    end
    env.wait_cycles(100);

    env.apb.peek(20'h1_1F40, data);
    ak_tb_log::check(data[31] && status_of(data) == CST_DONE, $sformatf(
                     "handover: group 1 status word 0x%08h", data));
    env.apb.peek(20'h1_1F44, data);
    ak_tb_log::check(data[31] && status_of(data) == CST_DONE, $sformatf(
                     "handover: group 2 status word 0x%08h", data));
    read_expect(20'h1_1F48, image[7][1023], "handover: scalar read of word 1023 after the hand-over");
    read_expect(20'h1_1F4C, image[7][0], "handover: scalar read of word 0 after the hand-over");
    env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * 7), data);
    ak_tb_log::check(data[6:5] == 2'(OWN_GROUP) && data[4:0] == 5'd2, $sformatf(
                     "handover: bank 7 BANK_STAT 0x%08h, expected group 2", data));
    compare_bank(7);
    compare_bank(8, 0, 511);
  endtask

endclass

// ===========================================================================
// Test names
// ===========================================================================

class ak_tb_top_tests;

  static function ak_tb_test create(string name, ak_tb_env env);
    ak_test_agen        agen;
    ak_test_agen_bounds agen_bounds;
    ak_test_cmac_ops    cmac_ops;
    ak_test_preempt     preempt;
    ak_test_dma         dma;
    ak_test_sched       sched;
    ak_test_run_control run_control;
    ak_test_dfe_detect  dfe_detect;
    ak_test_dfe_agc     dfe_agc;
    ak_test_loop_yield  loop_yield;
    ak_test_handover_wrap handover_wrap;

    case (name)
      "agen":        begin agen = new(env); return agen; end
      "agen_bounds": begin agen_bounds = new(env); return agen_bounds; end
      "cmac_ops":    begin cmac_ops = new(env); return cmac_ops; end
      "preempt":     begin preempt = new(env); return preempt; end
      "dma":         begin dma = new(env); return dma; end
      "sched":       begin sched = new(env); return sched; end
      "run_control": begin run_control = new(env); return run_control; end
      "dfe_detect":  begin dfe_detect = new(env); return dfe_detect; end
      "dfe_agc":     begin dfe_agc = new(env); return dfe_agc; end
      "loop_yield":  begin loop_yield = new(env); return loop_yield; end
      "handover_wrap": begin handover_wrap = new(env); return handover_wrap; end
      default:       return ak_tb_abort_tests::create(name, env);
    endcase
  endfunction

endclass
