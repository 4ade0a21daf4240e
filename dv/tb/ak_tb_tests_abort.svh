// =============================================================================
// ak_tb_tests_abort.svh : abort sweeps across a job issue, short resets
// =============================================================================

// ===========================================================================
// Abort across a job issue
// ===========================================================================

// From reset, context 0 of group 6 claims banks 4 and 5 in jobs.c and
// issues one job on them, which takes the fast start. The abort of group 6
// is placed so that its first cycle t0 falls from four cycles before the
// issue's EX cycle to four after it, one round per offset and every round
// from reset. The cause is a GRP_CMD ABORT written over APB (+cause=sw), a
// deadline miss of group 6 (+cause=miss) or each in turn (+cause=both).
// +unit names the job's unit (dma, cmac0, calu, bit, vit), and the DMA job
// moves 32 words between bank 4 and system memory in the direction of
// +direction (to, from, or both in turn).
//
// The EX cycle is the issue's retire record less three cycles, the distance
// from EX to the record of an instruction that does not stall after EX. The
// rounds hold it to section 8 of the interface: an issue with t0 at or
// before its EX cycle is squashed and leaves no record, and a later one
// retires at the cycle of an undisturbed round. The list runs each sweep with
// the model and with +no_model. With the model, an issue that retires after
// t0 is checked against the owners from before the abort and its job is
// taken as dropped by the sequence.
class ak_test_abort_sweep extends ak_test_jobs;

  localparam int        JOB_CTX       = 0;
  localparam int        GROUP         = 6;
  localparam int        OTHER_GROUP   = 9;
  localparam bit [15:0] JOB_BANKS     = 16'h0030;
  localparam int        WORDS         = 32;
  localparam bit [31:0] SYSMEM_BASE   = 32'h4C00_0000;
  localparam int        FIRST_OFFSET  = -4;
  localparam int        LAST_OFFSET   = 4;
  localparam int        ABORT_BOUND   = 64;
  localparam int        ISSUE_TO_REC  = 3;
  localparam int        START_BOUND   = 400;
  localparam bit [6:0]  OPC_ISSUE     = 7'h7B;

  string  unit_name = "dma";

  // Trace events of the current round, in cycles from the end of its reset
  longint now;
  longint issue_record;
  longint first_cycle;
  longint restart_cycle;
  longint other_first;
  longint other_restart;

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
    forever begin
      @(env.trc_vif.cb);
      if (!env.trc_vif.cb.rst_n) begin
        now = 0;
        continue;
      end
      now++;
      rec = env.trc_vif.cb.rec;
      abt = env.trc_vif.cb.abt;
      if (rec.valid === 1'b1 && rec.ctx == 3'(JOB_CTX) && rec.insn[6:0] == OPC_ISSUE &&
          issue_record < 0) begin
        issue_record = now;
      end
      if (abt.first_valid === 1'b1) begin
        if (abt.first_groups[GROUP] === 1'b1 && first_cycle < 0) first_cycle = now;
        if (abt.first_groups[OTHER_GROUP] === 1'b1 && other_first < 0) other_first = now;
      end
      if (abt.restart_valid === 1'b1) begin
        if (abt.restart_groups[GROUP] === 1'b1 && restart_cycle < 0) restart_cycle = now;
        if (abt.restart_groups[OTHER_GROUP] === 1'b1 && other_restart < 0) other_restart = now;
      end
    end
  endtask

  task wait_until(longint cycle);
    while (now < cycle) @(env.trc_vif.cb);
  endtask

  // ===========================================================================
  // Job of the round
  // ===========================================================================

  function void fill_sysmem();
    for (int beat = 0; beat < WORDS / 4; beat++) begin
      bit [31:0]  addr = SYSMEM_BASE + 32'(16 * beat);
      bit [127:0] data = {$urandom, $urandom, $urandom, $urandom};
      env.axi.mem[addr[31:4]] = data;
`ifdef AK_TB_MODEL
      for (int lane = 0; lane < 4; lane++) ak_model_sysmem_write(addr + 32'(4 * lane), data[32 * lane +: 32]);
`endif
    end
`ifdef AK_TB_MODEL
    ak_model_sysmem_region(SYSMEM_BASE, 4 * WORDS);
`endif
  endfunction

  // Banks 4 (first) and 5 (second) only, so that the group owns every bank
  // of the job
  function void add_round_job(bit to_bank);
    jobs_table[JOB_CTX].delete();
    ext_params[JOB_CTX].delete();
    case (unit_name)
      "cmac0": begin
        add_job(JOB_CTX, desc0(0, 0, WORDS), desc1(0, 1023, 4, 0, 0), desc0(0, 0, WORDS),
                desc1(0, 1023, 5, 0, 0), 32'h0, 32'h0, 32'h0, OP_DOT, UNIT_CMAC0);
      end
      "calu": begin
        add_job(JOB_CTX, desc0(0, 0, WORDS), desc1(0, 1023, 4, 0, 0), 32'h0, 32'h0, desc0(0, 0, WORDS),
                desc1(0, 1023, 5, 0, 1), 32'h0, 3, UNIT_CALU);
      end
      "bit": begin
        // PACK of 128 LLRs from 32 words into 4
        for (int word = 1; word < 4; word++) ext_params[JOB_CTX].push_back(32'h0);
        add_job(JOB_CTX, desc0(0, 0, WORDS), desc1(0, 1023, 4, 0, 0), desc0(0, 0, 4),
                desc1(0, 1023, 5, 0, 1), 32'h0, 32'h0, 32'(4 * WORDS), 5 | CTL_EXT, UNIT_BIT);
      end
      "vit": begin
        // One whole block of 64 steps at rate 1/2 from state 0, terminated
        ext_params[JOB_CTX].push_back(32'd64);
        ext_params[JOB_CTX].push_back(32'h0000_0101);
        ext_params[JOB_CTX].push_back(32'h0);
        add_job(JOB_CTX, desc0(0, 0, WORDS), desc1(0, 1023, 4, 0, 0), desc0(0, 0, 40),
                desc1(0, 1023, 5, 0, 1), 32'h0, 32'h0, 32'h0000_795B | (32'h3 << 16), 1 | CTL_EXT,
                UNIT_VIT);
      end
      default: begin
        add_job(JOB_CTX, desc0(0, 0, WORDS), desc1(0, 1023, 4, 0, to_bank), 32'h0, 32'h0, 32'h0, 32'h0,
                SYSMEM_BASE, 0, UNIT_DMA);
      end
    endcase
  endfunction

  // ===========================================================================
  // One round
  // ===========================================================================

  // place is the APB gap before GRP_CMD ABORT (sw) or GRP_DEADLINE (miss),
  // both counted from the POST that lets the program run its table
  task round(bit miss, bit to_bank, int place, output longint t0, output bit issued);
    bit [31:0]   data;
    bit          ok;
    apb_status_e status;
    longint      other_write;
    string       what;

    env.reset(4);
    issued        = 0;
    issue_record  = -1;
    first_cycle   = -1;
    restart_cycle = -1;
    other_first   = -1;
    other_restart = -1;
    rounds_run++;

    loaded = 0;
    load_program();
    fill_random(4);
    fill_random(5);
    fill_sysmem();
    add_round_job(to_bank);
    banks[JOB_CTX] = JOB_BANKS;
    flags[JOB_CTX] = 32'h0;
    write_table(JOB_CTX);
    if (miss) env.apb.poke(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_DEADLINE), 32'(place));
    start_ctx(JOB_CTX, GROUP);
    go(JOB_CTX);

    if (miss) env.apb.write(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_CMD), 32'h1, status, 4'hf, 0);
    else env.apb.write(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_CMD), 32'h4, status, 4'hf, place);
    ak_tb_log::check(status == APB_OKAY, $sformatf("abort_sweep: GRP_CMD write ended %s", status.name()));

    for (int n = 0; n < START_BOUND && first_cycle < 0; n++) @(env.trc_vif.cb);
    t0     = first_cycle;
    what   = $sformatf("abort_sweep: %s %s%s place %0d", unit_name, miss ? "miss" : "sw",
                       unit_name == "dma" ? (to_bank ? " to bank" : " from bank") : "", place);
    if (first_cycle < 0) begin
      ak_tb_log::error($sformatf("%s: no abort of group %0d started", what, GROUP));
      rounds_failed++;
      return;
    end

    // Every resource of the group back within the bound
    wait_until(t0 + ABORT_BOUND);
    issued = issue_record >= 0;
    ak_tb_log::info($sformatf("%s: t0 %0d, issue record %0d, restart %0d", what, t0, issue_record,
                              restart_cycle));
    ok = restart_cycle >= 0 && restart_cycle - t0 <= ABORT_BOUND;
    ak_tb_log::check(ok, $sformatf("%s: group %0d not restarted %0d cycles after t0 %0d (restart %0d)",
                                   what, GROUP, ABORT_BOUND, t0, restart_cycle));
    env.apb.peek(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_STATUS), data);
    ok &= data[1:0] == 2'b00 && data[11:8] == 4'd1 && data[18:16] == 3'(miss ? AC_MISS : AC_SW);
    ak_tb_log::check(data[1:0] == 2'b00 && data[11:8] == 4'd1 &&
                     data[18:16] == 3'(miss ? AC_MISS : AC_SW), $sformatf(
                     "%s: GRP_STATUS 0x%08h, expected epoch 1, cause %s, not ABORTING", what, data,
                     miss ? "MISS" : "SW"));
    env.apb.peek(ak_tb_regs::grp_reg(GROUP, ak_tb_regs::GRP_ABORTS), data);
    ok &= data == 32'd1;
    ak_tb_log::check(data == 32'd1, $sformatf("%s: GRP_ABORTS %0d, expected 1", what, data));
    for (int bank = 4; bank <= 5; bank++) begin
      env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * bank), data);
      ok &= data[6:5] == 2'(OWN_FREE) && data[14:13] == 2'(OWN_FREE) && data[26:24] == data[30:28];
      ak_tb_log::check(data[6:5] == 2'(OWN_FREE) && data[14:13] == 2'(OWN_FREE) &&
                       data[26:24] == data[30:28], $sformatf(
                       "%s: bank %0d BANK_STAT 0x%08h, expected home FREE and no ticket", what, bank,
                       data));
    end
    env.apb.peek(ak_tb_regs::ctx_reg(JOB_CTX, ak_tb_regs::CTX_STATUS), data);
    ok &= data[2:0] == 3'(CS_WAITING);
    ak_tb_log::check(data[2:0] == 3'(CS_WAITING), $sformatf("%s: CTX_STATUS 0x%08h, expected WAITING",
                                                            what, data));
    env.apb.peek(ak_tb_regs::ctx_reg(JOB_CTX, ak_tb_regs::CTX_JOBS), data);
    ok &= data == 32'h0;
    ak_tb_log::check(data == 32'h0, $sformatf("%s: CTX_JOBS 0x%08h after the abort", what, data));
    env.apb.peek(ak_tb_regs::STATUS, data);
    ok &= data[2];
    ak_tb_log::check(data[2], $sformatf("%s: STATUS 0x%08h without SCHED_IDLE", what, data));

    // A later abort of another group
    env.apb.write(ak_tb_regs::grp_reg(OTHER_GROUP, ak_tb_regs::GRP_CMD), 32'h4, status, 4'hf, 0);
    other_write = now;
    wait_until(other_write + ABORT_BOUND);
    env.apb.peek(ak_tb_regs::grp_reg(OTHER_GROUP, ak_tb_regs::GRP_ABORTS), data);
    ok &= data == 32'd1 && other_restart >= 0;
    ak_tb_log::check(data == 32'd1 && other_restart >= 0, $sformatf(
                     "%s: abort of group %0d after it not complete within %0d cycles (GRP_ABORTS %0d, restart %0d)",
                     what, OTHER_GROUP, ABORT_BOUND, data, other_restart));
    if (!ok) begin
      rounds_failed++;
      report_state();
    end
  endtask

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // A first round places the abort late, after the issue has retired, which
  // gives the EX cycle and the cycles from place to t0. The offsets follow
  // from them, and each round checks the offset it met.
  task sweep(bit miss, bit to_bank);
    longint t0;
    bit     issued;
    int     place = 24;
    longint ex_cycle = -1;
    longint base_t0;
    int     base_place;
    bit     met[int];
    string  what = $sformatf("abort_sweep: %s %s%s", unit_name, miss ? "miss" : "sw",
                             unit_name == "dma" ? (to_bank ? " to bank" : " from bank") : "");

    for (int attempt = 0; attempt < 5 && ex_cycle < 0; attempt++) begin
      round(miss, to_bank, place, t0, issued);
      if (t0 >= 0 && issue_record >= 0 && issue_record + 2 < t0) ex_cycle = issue_record - ISSUE_TO_REC;
      else place *= 2;
    end
    if (ex_cycle < 0) begin
      ak_tb_log::error($sformatf("%s: no round placed the abort after the issue", what));
      return;
    end
    base_t0    = t0;
    base_place = place;
    ak_tb_log::info($sformatf("%s: issue EX cycle %0d, place %0d gives t0 %0d", what, ex_cycle, place, t0));

    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      int target = base_place + int'(ex_cycle + offset - base_t0);
      if (target < 0) begin
        ak_tb_log::error($sformatf("%s: offset %0d needs place %0d", what, offset, target));
        continue;
      end
      round(miss, to_bank, target, t0, issued);
      if (t0 < 0) continue;
      met[int'(t0 - ex_cycle)] = 1;
      ak_tb_log::check(issued == (t0 > ex_cycle), $sformatf(
                       "%s: t0 at EX plus %0d, issue %s", what, int'(t0 - ex_cycle),
                       issued ? "retired" : "squashed"));
      if (issued) begin
        ak_tb_log::check(issue_record == ex_cycle + ISSUE_TO_REC, $sformatf(
                         "%s: issue record at %0d, undisturbed at %0d", what, issue_record,
                         ex_cycle + ISSUE_TO_REC));
      end
    end
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      ak_tb_log::check(met.exists(offset), $sformatf("%s: no round met t0 at EX plus %0d", what, offset));
    end
  endtask

  virtual task body();
    string cause = "sw";
    string direction = "both";
    void'($value$plusargs("unit=%s", unit_name));
    void'($value$plusargs("cause=%s", cause));
    void'($value$plusargs("direction=%s", direction));
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    fork
      monitor();
    join_none

    for (int pass = 0; pass < 2; pass++) begin
      bit miss = pass == 1;
      if (cause != "both" && (cause == "miss") != miss) continue;
      if (unit_name != "dma") begin
        sweep(miss, 0);
        continue;
      end
      if (direction != "from") sweep(miss, 1);
      if (direction != "to") sweep(miss, 0);
    end
    ak_tb_log::info($sformatf("abort_sweep: %0d rounds, %0d failed", rounds_run, rounds_failed));
  endtask

endclass

// ===========================================================================
// Reset of one cycle under a job
// ===========================================================================

// Context 0 of group 1 runs an ALU cluster COPY of 1,024 words from bank 1
// to bank 2. Once BANK_STAT of bank 1 shows the job's ticket being served
// (next 2, serve 1), i_rst_n is low for exactly one edge, ID is read in the
// first cycle after it, and the same job then runs again from reset to
// completion, with bank 2 checked against the copy and the model.
// +rounds sets the number of rounds, each from a reset of four cycles and
// with the short reset at a random delay into the job.
class ak_test_reset_in_calu extends ak_test_jobs;

  localparam int JOB_CTX = 0;
  localparam int GROUP   = 1;

  int low_edges;
  int low_run;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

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

  function void add_copy_job();
    jobs_table[JOB_CTX].delete();
    add_job(JOB_CTX, desc0(0, 0, BANK_WORDS), desc1(0, 1023, 1, 0, 0), 32'h0, 32'h0,
            desc0(0, 0, BANK_WORDS), desc1(0, 1023, 2, 0, 1), 32'h0, 3, UNIT_CALU);
    image[2] = image[1];
  endfunction

  task start_job();
    add_copy_job();
    banks[JOB_CTX] = 16'h0006;
    flags[JOB_CTX] = 32'h0;
    loaded = 0;
    write_table(JOB_CTX);
    start_ctx(JOB_CTX, GROUP);
    go(JOB_CTX);
  endtask

  virtual task body();
    int          rounds = 2;
    bit [31:0]   data;
    bit          seen;
    bit          reached;
    apb_status_e status;

    void'($value$plusargs("rounds=%d", rounds));
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    fork
      count_low();
    join_none

    for (int round = 0; round < rounds; round++) begin
      env.reset(4);
      fill_random(1);
      fill_random(2);
      known[1] = 1;
      known[2] = 1;
      start_job();

      // Job running on bank 1
      seen = 0;
      for (int n = 0; n < 200 && !seen; n++) begin
        env.apb.read(REG_BASE + 20'hA00 + ADDR_W'(8 * 1), data, status, 0);
        seen = data[26:24] == 3'd2 && data[30:28] == 3'd1;
      end
      ak_tb_log::check(seen, $sformatf("reset_in_calu: round %0d, bank 1 BANK_STAT 0x%08h, never next 2 serve 1",
                                       round, data));
      env.wait_cycles($urandom_range(40));

      // One edge of reset, ID read in the first cycle after it
      env.assert_reset();
      env.release_reset();
      env.apb.read(ak_tb_regs::ID, data, status, 0);
      ak_tb_log::check(status == APB_OKAY && data == ak_tb_regs::ID_VALUE, $sformatf(
                       "reset_in_calu: first-cycle ID read 0x%08h (%s)", data, status.name()));
      ak_tb_log::check(low_edges == 1, $sformatf("reset_in_calu: reset held for %0d edges, expected 1",
                                                 low_edges));
      env.apb.peek(REG_BASE + 20'hA00 + ADDR_W'(8 * 1), data);
      ak_tb_log::check(data == 32'h0, $sformatf("reset_in_calu: bank 1 BANK_STAT 0x%08h after reset", data));

      // The job again from reset
      fill_random(1);
      start_job();
      wait_ctx(JOB_CTX, ST_DONE, 400, reached);
      if (!reached) return;
      read_results(JOB_CTX);
      ak_tb_log::check(results[JOB_CTX][0][31] && status_of(results[JOB_CTX][0]) == CST_DONE, $sformatf(
                       "reset_in_calu: copy after the reset, status word 0x%08h", results[JOB_CTX][0]));
      compare_bank(2);
    end
  endtask

endclass

// ===========================================================================
// Test names
// ===========================================================================

class ak_tb_abort_tests;

  static function ak_tb_test create(string name, ak_tb_env env);
    ak_test_abort_sweep   sweep;
    ak_test_reset_in_calu reset_in_calu;

    case (name)
      "abort_sweep":   begin sweep = new(env); return sweep; end
      "reset_in_calu": begin reset_in_calu = new(env); return reset_in_calu; end
      "own_abort_sweep": return ak_test_own_abort_sweep::make(env);
      default:         return ak_tb_ring_abort_tests::create(name, env);
    endcase
  endfunction

endclass
