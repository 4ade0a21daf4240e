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
  localparam int ONES_BANK   = 2;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task fill_inputs();
    bit [31:0] words[$];
    fill_random(0);
    fill_random(3);
    fill_random(1, 0, TABLE_FIRST - 1);
    for (int n = TABLE_FIRST; n < BANK_WORDS; n++) words.push_back({16'($urandom), 16'($urandom_range(127))});
    fill_bank(1, TABLE_FIRST, BANK_WORDS - 1, words);
    fill_value(ONES_BANK, ONE);
    foreach (known[b]) known[b] = b <= 3;
  endtask

  // Source and destination for a read mode and a write mode
  function void pick_banks(int read_mode, int write_mode, output int src, output int dst);
    int choices[$] = '{0, 1, 3};
    src = read_mode == 3 ? 1 : choices[$urandom_range(2)];
    dst = write_mode == 3 ? 1 : choices[$urandom_range(2)];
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
    if (!random_desc(write_mode, count, dst, 1, dst == 1 ? TABLE_FIRST - 1 : BANK_WORDS - 1,
                     dst != 1, TABLE_FIRST, d0, d1)) return 0;
    add_copy(ctx, a0, a1, ONES_BANK, d0, d1);
    return 1;
  endfunction

  function void directed(int ctx);
    // Unaligned stride-1 copies, both ends of the bank
    add_copy(ctx, desc0(3, 0, 13), desc1(0, 1023, 0, 0, 0), ONES_BANK,
             desc0(6, 0, 13), desc1(6, 18, 3, 0, 1));
    add_copy(ctx, desc0(1017, 0, 7), desc1(1017, 1023, 3, 0, 0), ONES_BANK,
             desc0(1, 0, 7), desc1(1, 7, 0, 0, 1));

    // Circular windows across the bank edge, read and written
    add_copy(ctx, desc0(1021, 1, 23), desc1(1020, 3, 0, 2, 0), ONES_BANK,
             desc0(100, 0, 23), desc1(0, 1023, 3, 0, 1));
    add_copy(ctx, desc0(200, 0, 19), desc1(0, 1023, 3, 0, 0), ONES_BANK,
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

// ===========================================================================
// Test names
// ===========================================================================

class ak_tb_top_tests;

  static function ak_tb_test create(string name, ak_tb_env env);
    ak_test_agen agen;

    case (name)
      "agen":  begin agen = new(env); return agen; end
      default: return null;
    endcase
  endfunction

endclass
