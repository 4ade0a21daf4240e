// =============================================================================
// ak_tb_agen.svh : address sequences and job tables for top-level tests
// =============================================================================

// Address sequence of one descriptor, written from the memory unit
// document apart from the reference model, so that generator tests have a
// second opinion on every address.
class ak_tb_agen;

  static function int count_of(bit [31:0] word0);
    return word0[31:21] == 0 ? BANK_WORDS : int'(word0[31:21]);
  endfunction

  static function int rev_bits(int x, int w);
    int r = 0;
    for (int k = 0; k < w; k++) r |= ((x >> k) & 1) << (w - 1 - k);
    return r;
  endfunction

  static function int rev_digits(int x, int d);
    int r = 0;
    for (int k = 0; k < d; k++) r |= ((x >> (2 * k)) & 3) << (2 * (d - 1 - k));
    return r;
  endfunction

  static function int pos_mod(int x, int m);
    int r = x % m;
    return r < 0 ? r + m : r;
  endfunction

  // Fills addr with the addresses of the elements before the first fault
  // and returns that element, or -1 when no element faults. words is the
  // bank's image, for indirect mode.
  static function int addresses(bit [31:0] word0, bit [31:0] word1, const ref bit [31:0] words[BANK_WORDS],
                               ref int addr[$]);
    int base  = int'(word0[9:0]);
    int step  = int'($signed(word0[20:10]));
    int count = count_of(word0);
    int lo    = int'(word1[9:0]);
    int hi    = int'(word1[19:10]);
    int mode  = int'(word1[26:24]);
    int size  = 0;
    int digit = 0;
    int length;
    int offset;

    addr.delete();

    // Argument checks, element 0
    case (mode)
      2: begin
        length = pos_mod(hi - lo, BANK_WORDS) + 1;
        offset = pos_mod(base - lo, BANK_WORDS);
        if (offset >= length || 4 * (step < 0 ? -step : step) > length) return 0;
      end
      4: if (word0[13:10] < 1 || word0[13:10] > 10) return 0;
      5: if (word0[12:10] < 1 || word0[12:10] > 5) return 0;
      6: begin
        size  = int'(word0[12:10]);
        digit = int'(word0[15:13]);
        if (size < 1 || size > 5 || digit >= size) return 0;
      end
      7: return 0;
      default: ;
    endcase

    for (int e = 0; e < count; e++) begin
      int a;
      case (mode)
        0: a = base + e;
        1: a = base + e * step;
        2: begin
          a      = (lo + offset) % BANK_WORDS;
          offset = (offset + step) % length;
          if (offset < 0) offset += length;
        end
        3: begin
          int t = int'(word0[19:10]);
          if (t + e > BANK_WORDS - 1) return e;
          a = base + int'(words[t + e][15:0]);
        end
        4: begin
          int w = int'(word0[13:10]);
          int m = e % (1 << w);
          a = base + e - m + rev_bits(m, w);
        end
        5: begin
          int d = int'(word0[12:10]);
          int m = e % (1 << (2 * d));
          a = base + e - m + rev_digits(m, d);
        end
        default: begin
          int b = e / 4;
          int m = e % 4;
          int g = (b >> (2 * digit)) * (1 << (2 * (digit + 1))) + m * (1 << (2 * digit)) +
                  b % (1 << (2 * digit));
          if (word0[16]) begin
            int span = 1 << (2 * size);
            g = g - g % span + rev_digits(g % span, size);
          end
          a = base + g;
        end
      endcase
      if (mode != 2 && (a < 0 || a > BANK_WORDS - 1 || a < lo || a > hi)) return e;
      addr.push_back(a);
    end
    return -1;
  endfunction

endclass

// ===========================================================================
// Job-table tests
// ===========================================================================

// Context n runs dv/tests/cases/fw/jobs.c on the table in its DTCM region.
// The testbench keeps its own image of the banks for jobs whose output it
// can predict without the model (VMUL by one).
class ak_test_jobs extends ak_tb_test;

  localparam bit [ADDR_W-1:0] REGION_BASE   = 20'h1_0400;
  localparam int              REGION_STRIDE = 32'h500;
  localparam int              W_COUNT       = 0;
  localparam int              W_BANKS       = 1;
  localparam int              W_FLAGS       = 2;
  localparam int              W_STATE       = 3;
  localparam int              W_SUM         = 4;
  localparam int              W_PASSES      = 5;
  localparam int              W_WAIT        = 6;
  localparam int              W_TABLE       = 8;
  localparam int              W_RESULT      = 200;
  localparam int              W_EXT         = 296;
  localparam int              EXT_JOBS      = 8;
  localparam int              CTL_EXT       = 32'h40;
  localparam int              CTL_CHAIN     = 32'h100;
  localparam int              MAX_JOBS      = 24;

  localparam bit [31:0]       FLAG_YIELD    = 32'h1;
  localparam bit [31:0]       FLAG_SUM      = 32'h2;
  localparam bit [31:0]       FLAG_SPIN     = 32'h4;
  localparam bit [31:0]       FLAG_REPEAT   = 32'h8;

  localparam int              OP_FFT        = 1;
  localparam int              OP_DOT        = 2;
  localparam int              OP_CORR       = 3;
  localparam int              OP_VMUL       = 4;
  localparam int              OP_MATVEC     = 5;

  // Q14 one, I in bits 15:0
  localparam bit [31:0]       ONE           = 32'h0000_4000;

  bit [31:0] image[NUM_BANK][BANK_WORDS];
  bit        known[NUM_BANK];

  bit [31:0] jobs_table[NUM_CTX][$];
  // Parameter words 1 to 3 of the first EXT_JOBS jobs of a table
  bit [31:0] ext_params[NUM_CTX][$];
  bit [31:0] flags[NUM_CTX];
  bit [15:0] banks[NUM_CTX];
  bit [31:0] results[NUM_CTX][$];
  bit [31:0] sums[NUM_CTX];
  bit        loaded;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  static function bit [ADDR_W-1:0] region(int ctx, int word);
    return REGION_BASE + ADDR_W'(ctx * REGION_STRIDE + 4 * word);
  endfunction

  static function bit [31:0] desc0(int base, int step, int count);
    return {11'(count), 11'(step), 10'(base)};
  endfunction

  static function bit [31:0] desc1(int lo, int hi, int bank, int mode, bit write);
    return {4'h0, write, 3'(mode), 4'(bank), 10'(hi), 10'(lo)};
  endfunction

  function void add_job(int ctx, bit [31:0] a0, bit [31:0] a1, bit [31:0] b0, bit [31:0] b1,
                        bit [31:0] d0, bit [31:0] d1, bit [31:0] param, int op, int unit = 0);
    jobs_table[ctx].push_back(a0);
    jobs_table[ctx].push_back(a1);
    jobs_table[ctx].push_back(b0);
    jobs_table[ctx].push_back(b1);
    jobs_table[ctx].push_back(d0);
    jobs_table[ctx].push_back(d1);
    jobs_table[ctx].push_back(param);
    jobs_table[ctx].push_back(32'(op) | (32'(unit % 4) << 4) | (32'(unit / 4) << 7));
  endfunction

  function int jobs_of(int ctx);
    return jobs_table[ctx].size() / 8;
  endfunction

  // ===========================================================================
  // Banks
  // ===========================================================================

  task fill_bank(int bank, int first, int last, bit [31:0] words[$]);
    for (int n = first; n <= last; n++) begin
      image[bank][n] = words[n - first];
      env.apb.poke(ak_tb_regs::bank_word(bank, n), image[bank][n]);
    end
  endtask

  task fill_random(int bank, int first = 0, int last = BANK_WORDS - 1);
    bit [31:0] words[$];
    for (int n = first; n <= last; n++) words.push_back($urandom);
    fill_bank(bank, first, last, words);
  endtask

  task fill_value(int bank, bit [31:0] value, int first = 0, int last = BANK_WORDS - 1);
    bit [31:0] words[$];
    for (int n = first; n <= last; n++) words.push_back(value);
    fill_bank(bank, first, last, words);
  endtask

  // Every word against the model, and against the image where it is known
  task compare_bank(int bank, int first = 0, int last = BANK_WORDS - 1);
    bit [31:0] data;
    int        model_bad = 0;
    int        image_bad = 0;
    for (int n = first; n <= last; n++) begin
      env.apb.peek(ak_tb_regs::bank_word(bank, n), data);
      if (env.model.active && data != env.model.read_word(ak_tb_regs::bank_word(bank, n))) begin
        if (model_bad < 4) ak_tb_log::info($sformatf(
            "jobs: bank %0d word %0d is 0x%08h, model 0x%08h", bank, n, data,
            env.model.read_word(ak_tb_regs::bank_word(bank, n))));
        model_bad++;
      end
      if (known[bank] && data != image[bank][n]) begin
        if (image_bad < 4) ak_tb_log::info($sformatf(
            "jobs: bank %0d word %0d is 0x%08h, expected 0x%08h", bank, n, data, image[bank][n]));
        image_bad++;
      end
    end
    if (env.sb.need_model("bank comparison")) begin
      ak_tb_log::check(model_bad == 0, $sformatf("jobs: %0d words of bank %0d differ from the model",
                                                 model_bad, bank));
    end
    if (known[bank]) begin
      ak_tb_log::check(image_bad == 0, $sformatf(
                       "jobs: %0d words of bank %0d differ from the independent address sequences",
                       image_bad, bank));
    end
  endtask

  // ===========================================================================
  // Contexts
  // ===========================================================================

  task write_table(int ctx, int first_job = 0, int count = -1);
    if (count < 0) count = jobs_of(ctx) - first_job;
    if (count > MAX_JOBS) ak_tb_log::error($sformatf("jobs: table of ctx %0d too long", ctx));
    env.apb.poke(region(ctx, W_COUNT), 32'(count));
    env.apb.poke(region(ctx, W_BANKS), 32'(banks[ctx]));
    env.apb.poke(region(ctx, W_FLAGS), flags[ctx]);
    env.apb.poke(region(ctx, W_STATE), ST_BOOT);
    env.apb.poke(region(ctx, W_SUM), 32'h0);
    for (int n = 0; n < 8 * count; n++) begin
      env.apb.poke(region(ctx, W_TABLE + n), jobs_table[ctx][8 * first_job + n]);
    end
    if (first_job == 0) begin
      for (int n = 0; n < ext_params[ctx].size() && n < 3 * EXT_JOBS; n++) begin
        env.apb.poke(region(ctx, W_EXT + n), ext_params[ctx][n]);
      end
    end
  endtask

  task load_program();
    bit ok;
    if (loaded) return;
    env.apb.load_image(env.cfg.path(env.cfg.fw_dir, "jobs.itcm.hex"),
                       env.cfg.path(env.cfg.fw_dir, "jobs.dtcm.hex"), ok);
    loaded = ok;
  endtask

  // An IDLE context is started with CTX_WAKE = SW. A context left over from
  // a previous table is restarted by an abort of its group and woken with
  // SW, or with +restart_halt by HALT and START.
  task start_ctx(int ctx, int group);
    bit [31:0] data;
    bit        reached;
    load_program();
    env.apb.peek(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_STATUS), data);
    if (data[2:0] == 3'(CS_IDLE)) begin
      env.apb.poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_WAKE), 32'h80);
      env.apb.boot_ctx(ctx, 32'(ITCM_BASE), FW_STACK - 32'(ctx * 32'h100), group);
    end else if ($test$plusargs("restart_halt")) begin
      env.apb.poke(ak_tb_regs::ctx_reg(ctx, ak_tb_regs::CTX_CTRL), 32'h2);
      env.apb.boot_ctx(ctx, 32'(ITCM_BASE), FW_STACK - 32'(ctx * 32'h100), group);
    end else begin
      env.apb.poke(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_CMD), 32'h4);
      env.wait_cycles(64);
      env.apb.poll(ak_tb_regs::grp_reg(group, ak_tb_regs::GRP_STATUS), 32'h2, 32'h0, 50, reached);
      ak_tb_log::check(reached, $sformatf("jobs: abort of group %0d to restart ctx %0d did not end",
                                          group, ctx));
      env.apb.poke(ak_tb_regs::POST, 32'h1 << ctx);
    end
  endtask

  // Waits for READY and posts SW, unless the program has already gone on
  task go(int ctx);
    bit [31:0] data;
    for (int n = 0; n < 200; n++) begin
      env.apb.peek(region(ctx, W_STATE), data);
      if (data != ST_BOOT) break;
      env.wait_cycles(32);
    end
    if (data == ST_READY) env.apb.poke(ak_tb_regs::POST, 32'h1 << ctx);
    else if (data == ST_BOOT) ak_tb_log::error($sformatf("jobs: ctx %0d did not reach READY", ctx));
  endtask

  task wait_ctx(int ctx, bit [31:0] state, int max_reads, output bit reached);
    bit [31:0] data;
    reached = 0;
    for (int n = 0; n < max_reads && !reached; n++) begin
      env.apb.peek(region(ctx, W_STATE), data);
      reached = data == state;
      if (!reached) env.wait_cycles(32);
    end
    if (!reached) begin
      ak_tb_log::error($sformatf("jobs: ctx %0d did not reach state %0d", ctx, state));
      report_state();
    end
  endtask

  task read_results(int ctx);
    bit [31:0] data;
    results[ctx].delete();
    for (int n = 0; n < 4 * (jobs_of(ctx) < MAX_JOBS ? jobs_of(ctx) : MAX_JOBS); n++) begin
      if (n % 4 == 3) continue;
      env.apb.peek(region(ctx, W_RESULT + n), data);
      results[ctx].push_back(data);
    end
    env.apb.peek(region(ctx, W_SUM), sums[ctx]);
  endtask

  // Status field of a result word
  static function int status_of(bit [31:0] word);
    return int'(word[6:4]);
  endfunction

  // ===========================================================================
  // Jobs that copy through VMUL by one
  // ===========================================================================

  // Applies the job to the image: D[d(e)] = A[a(e)]
  function bit copy_in_image(bit [31:0] a0, bit [31:0] a1, bit [31:0] d0, bit [31:0] d1);
    int read_addr[$];
    int write_addr[$];
    int src = int'(a1[23:20]);
    int dst = int'(d1[23:20]);
    if (ak_tb_agen::addresses(a0, a1, image[src], read_addr) >= 0) return 0;
    if (ak_tb_agen::addresses(d0, d1, image[dst], write_addr) >= 0) return 0;
    for (int e = 0; e < read_addr.size(); e++) image[dst][write_addr[e]] = image[src][read_addr[e]];
    return 1;
  endfunction

  function void add_copy(int ctx, bit [31:0] a0, bit [31:0] a1, int ones_bank, bit [31:0] d0,
                         bit [31:0] d1);
    int count = ak_tb_agen::count_of(a0);
    if (!copy_in_image(a0, a1, d0, d1)) ak_tb_log::error("agen: copy job with a bounds fault");
    add_job(ctx, a0, a1, desc0(0, 0, count), desc1(0, BANK_WORDS - 1, ones_bank, 0, 0), d0, d1,
            32'd14, OP_VMUL);
  endfunction

  // A random descriptor of the mode whose whole sequence lies in
  // [0, limit] and, unless wrap is set, does not wrap at the bank edge
  function bit random_desc(int mode, int count, int bank, bit write, int limit, bit wrap,
                           int table_first, output bit [31:0] word0, output bit [31:0] word1);
    int addr[$];
    for (int attempt = 0; attempt < 200; attempt++) begin
      int base = $urandom_range(limit);
      int step = 0;
      int lo   = 0;
      int hi   = BANK_WORDS - 1;
      bit tight = $urandom_range(1);
      int low_addr = BANK_WORDS;
      int high_addr = -1;
      case (mode)
        0: base = $urandom_range(limit - count + 1);
        1: step = $urandom_range(1) ? $urandom_range(24) : -int'($urandom_range(24));
        2: begin
          int length = 4 + $urandom_range(300);
          lo   = $urandom_range(BANK_WORDS - 1);
          hi   = (lo + length - 1) % BANK_WORDS;
          step = $urandom_range(length / 4);
          if ($urandom_range(1)) step = -step;
          base = (lo + $urandom_range(length - 1)) % BANK_WORDS;
          tight = 0;
        end
        3: begin
          step = table_first + $urandom_range(BANK_WORDS - table_first - count);
          base = $urandom_range(limit - 127);
        end
        4: begin
          step = 1 + $urandom_range(9);
          base = $urandom_range(limit);
        end
        5: begin
          step = 1 + $urandom_range(4);
          base = $urandom_range(limit);
        end
        6: begin
          int size  = 1 + $urandom_range(3);
          int digit = $urandom_range(size - 1);
          step = size | (digit << 3) | ($urandom_range(1) << 6);
          base = $urandom_range(limit);
        end
        default: ;
      endcase
      word0 = desc0(base, step, count);
      word1 = desc1(lo, hi, bank, mode, write);
      if (ak_tb_agen::addresses(word0, word1, image[bank], addr) >= 0) continue;
      foreach (addr[e]) begin
        if (addr[e] < low_addr) low_addr = addr[e];
        if (addr[e] > high_addr) high_addr = addr[e];
      end
      if (high_addr > limit) continue;
      if (mode == 2 && !wrap && lo > hi) continue;

      // A tight window puts the first and last addresses on its edges
      if (tight && mode != 2) word1 = desc1(low_addr, high_addr, bank, mode, write);
      return 1;
    end
    return 0;
  endfunction

endclass
