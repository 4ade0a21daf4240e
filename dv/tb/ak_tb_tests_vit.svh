// =============================================================================
// ak_tb_tests_vit.svh : Viterbi decode test through firmware
// =============================================================================

// Runs dv/tests/cases/fw/vit_decode: a terminated rate 3/4 block in three
// chained jobs (first, continue, last) with alternating input banks. The
// firmware checks the decoded bits against its source bits and measures the
// 900-step continue job from its issue to the return of vwait. The output
// bank, the recorded soft stream and the mailbox are dumped for
// dv/unit/vit/check_top.py, which repeats every job on the job model.
class ak_test_vit_decode extends ak_tb_test;

  localparam int                OUT_BANK    = 6;
  localparam int                REC_BANK    = 7;
  localparam int                NUM_JOBS    = 3;
  localparam int                MBOX_WORDS  = 17;
  localparam int                LIMIT       = 1200;
  localparam int                DETECT_MASK = 1 << EV_DETECT0;
  localparam bit [ADDR_W-1:0]   VIT_MBOX    = 20'h1_1F40;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task dump_bank(string name, int bank);
    bit [31:0] data;
    int fd = $fopen(env.cfg.path(env.cfg.out_dir, name), "w");
    if (fd == 0) begin
      ak_tb_log::error($sformatf("cannot write %s in %s", name, env.cfg.out_dir));
      return;
    end
    for (int w = 0; w < BANK_WORDS; w++) begin
      env.apb.peek(ak_tb_regs::bank_word(bank, w), data);
      $fdisplay(fd, "%08h", data);
    end
    $fclose(fd);
  endtask

  virtual task body();
    bit        reached;
    bit [31:0] mbox[MBOX_WORDS];
    int        fd;

    env.reset(4);
    env.sb.set_live(RGN_DTCM, 1);
    boot_program("vit_decode");
    wait_state(ST_DONE, 20000, reached);
    if (!reached) return;

    for (int n = 0; n < MBOX_WORDS; n++) env.apb.peek(VIT_MBOX + ADDR_W'(4 * n), mbox[n]);
    for (int j = 0; j < NUM_JOBS; j++) begin
      ak_tb_log::check(mbox[j][31] && mbox[j][2:0] == 3'(UNIT_VIT) && mbox[j][6:4] == 3'(CST_DONE),
                       $sformatf("vit: job %0d status word 0x%08h, expected valid, VIT, done", j,
                                 mbox[j]));
    end
    ak_tb_log::check(mbox[10] == 0, $sformatf("vit: %0d of %0d decoded bits differ from the source",
                                              mbox[10], mbox[11]));
    ak_tb_log::check(mbox[11] == 1300, $sformatf("vit: %0d bits decoded, expected 1300", mbox[11]));
    ak_tb_log::check(mbox[9] <= LIMIT, $sformatf(
                     "vit: the 900-step continue job took %0d cycles from issue to vwait, limit %0d",
                     mbox[9], LIMIT));
    ak_tb_log::info($sformatf("vit: 900-step continue job at rate 3/4, %0d cycles from issue to vwait",
                              mbox[9]));

    dump_bank("vit_out.hex", OUT_BANK);
    dump_bank("vit_rec.hex", REC_BANK);
    fd = $fopen(env.cfg.path(env.cfg.out_dir, "vit_mbox.hex"), "w");
    if (fd != 0) begin
      foreach (mbox[n]) $fdisplay(fd, "%08h", mbox[n]);
      $fclose(fd);
    end
  endtask

endclass

// Runs dv/tests/cases/fw/vit_false_detect: context 0 (group 1) decodes a
// narrowband block in three chained jobs while a software trigger of capture
// channel 0 hands the ring to packet group 2, whose context 1 queues a long
// decode job on it and then aborts its own group, as for a rejected header.
// The narrowband bits must match the source and the job model, and each of
// its jobs must finish within its steps plus 160 cycles of its issue.
class ak_test_vit_false_detect extends ak_test_vit_decode;

  localparam int                NB_GROUP    = 1;
  localparam int                PKT_CTX     = 1;
  localparam int                PKT_GROUP   = 2;
  localparam int                RING_BANK   = 0;
  localparam bit [31:0]         PKT_STACK   = 32'h1_1C00;
  localparam int                NB_STEPS[3] = '{200, 400, 300};

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  task start_packet_channel(bit [31:0] entry, output bit armed);
    bit [31:0] data;
    env.apb.poke(ak_tb_regs::grp_reg(PKT_GROUP, ak_tb_regs::GRP_DEADLINE), PACKET_DEADLINE);
    env.apb.poke(ak_tb_regs::ctx_reg(PKT_CTX, ak_tb_regs::CTX_WAKE), 32'(DETECT_MASK));
    env.apb.boot_ctx(PKT_CTX, entry, PKT_STACK, PKT_GROUP);
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_CFG), 32'h1 | (32'(PKT_GROUP) << 8));
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_BANKS), 32'(RING_BANK));
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_PRE), 32'h0);
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_WMARK), 32'd16);
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_CTRL), 32'h1);
    env.apb.poll(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), 32'h7, 32'h2, 200, armed);
    if (!armed) begin
      env.apb.peek(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_STAT), data);
      ak_tb_log::error($sformatf("vit: channel 0 not ARMED, CAP_STAT 0x%08h", data));
    end
  endtask

  virtual task body();
    bit        reached;
    bit        armed;
    bit [31:0] mbox[32];
    bit [31:0] data;
    int        fd;

    env.reset(4);
    env.sb.set_live(RGN_DTCM, 1);
    boot_program("vit_false_detect", 0, NB_GROUP);
    wait_state(ST_READY, 20000, reached);
    if (!reached) return;
    env.apb.peek(VIT_MBOX + ADDR_W'(4 * 19), data);
    start_packet_channel(data, armed);
    if (!armed) return;

    // The narrowband chain starts, and the false detect comes while its
    // first job holds the decoder
    env.apb.poke(ak_tb_regs::POST, 32'h1);
    env.wait_cycles(40);
    env.apb.poke(ak_tb_regs::cap_reg(0, ak_tb_regs::CAP_TRIG), 32'h1);
    wait_state(ST_DONE, 20000, reached);
    if (!reached) return;

    foreach (mbox[n]) env.apb.peek(VIT_MBOX + ADDR_W'(4 * n), mbox[n]);
    for (int j = 0; j < 3; j++) begin
      ak_tb_log::check(mbox[j][31] && mbox[j][2:0] == 3'(UNIT_VIT) && mbox[j][6:4] == 3'(CST_DONE),
                       $sformatf("vit: narrowband job %0d status word 0x%08h, expected done", j,
                                 mbox[j]));
      ak_tb_log::check(mbox[9+j] <= 32'(NB_STEPS[j] + 160), $sformatf(
                       "vit: narrowband job %0d of %0d steps took %0d cycles from issue", j,
                       NB_STEPS[j], mbox[9+j]));
      ak_tb_log::info($sformatf("vit: narrowband job %0d of %0d steps, %0d cycles from issue", j,
                                NB_STEPS[j], mbox[9+j]));
    end
    ak_tb_log::check(mbox[17] == 0 && mbox[18] == 900, $sformatf(
                     "vit: %0d of %0d narrowband bits differ from the source", mbox[17], mbox[18]));
    ak_tb_log::check(mbox[20] == 2, $sformatf("vit: packet context reached step %0d, expected 2",
                                              mbox[20]));
    // Packet job issued and its group aborted while the first narrowband job
    // held the decoder
    ak_tb_log::check(mbox[22] < mbox[21] && mbox[21] < mbox[23] && mbox[23] < mbox[22] + mbox[9],
                     $sformatf({"vit: narrowband job 0 from cycle %0d for %0d cycles, packet job ",
                                "issued at %0d and aborted at %0d"}, mbox[22], mbox[9], mbox[21],
                               mbox[23]));
    read_expect(ak_tb_regs::grp_reg(PKT_GROUP, ak_tb_regs::GRP_ABORTS), 32'h1,
                "vit: aborts of the packet group");
    read_expect(ak_tb_regs::grp_reg(NB_GROUP, ak_tb_regs::GRP_ABORTS), 32'h0,
                "vit: aborts of the narrowband group");
    read_expect(ak_tb_regs::grp_reg(NB_GROUP, ak_tb_regs::GRP_MISSES), 32'h0,
                "vit: deadline misses of the narrowband group");

    dump_bank("vit_out.hex", OUT_BANK);
    dump_bank("vit_rec.hex", REC_BANK);
    fd = $fopen(env.cfg.path(env.cfg.out_dir, "vit_mbox.hex"), "w");
    if (fd != 0) begin
      foreach (mbox[n]) $fdisplay(fd, "%08h", mbox[n]);
      $fclose(fd);
    end
  endtask

endclass

// dv/tests/cases/fw/vit_allmax: two whole rate 1/2 blocks of 900 steps with
// every soft value at its maximum, +31 (terminated from state 0) and -32
// (truncated, all states equal), so that the 12-bit path metrics wrap about
// fourteen times. The maximum-likelihood path is then the all-zero and the
// all-one input sequence, which the output bank must hold exactly; the
// completion records are checked by the reference model.
class ak_test_vit_allmax extends ak_tb_test;

  localparam int              OUT_BANK = 6;
  localparam int              STEPS    = 900;
  localparam bit [ADDR_W-1:0] MBOX     = 20'h1_1F40;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit        reached;
    bit [31:0] status, differ, data;
    bit [31:0] wanted[2] = '{32'h0, 32'hFFFF_FFFF};

    env.reset(4);
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    boot_program("vit_allmax");
    wait_state(ST_DONE, 20000, reached);
    if (!reached) return;

    for (int block = 0; block < 2; block++) begin
      env.apb.peek(MBOX + ADDR_W'(16 * block), status);
      env.apb.peek(MBOX + ADDR_W'(16 * block + 12), differ);
      ak_tb_log::check(status[31] && status[2:0] == 3'(UNIT_VIT) && status[6:4] == 3'(CST_DONE), $sformatf(
                       "vit all-max: block %0d status word 0x%08h, expected valid, VIT, done", block, status));
      ak_tb_log::check(differ == 0, $sformatf("vit all-max: block %0d, the program counted %0d wrong bits",
                                              block, differ));
    end

    // The second block's output is still in the bank
    for (int w = 0; w < (STEPS + 31) / 32; w++) begin
      bit [31:0] want = wanted[1];
      if (w == STEPS / 32) want &= (32'h1 << (STEPS % 32)) - 1;
      env.apb.peek(ak_tb_regs::bank_word(OUT_BANK, w), data);
      ak_tb_log::check(data == want, $sformatf("vit all-max: output word %0d 0x%08h, expected 0x%08h", w,
                                               data, want));
    end
  endtask

endclass

// Runs dv/tests/cases/fw/vit_killed_save: context 0 (group 1) completes the
// first job of a chained block, issues the continue job and aborts its own
// group as soon as the state area's header has lost its marker, which kills
// the save between its first beat and its second pass. The restarted
// program issues the continue job again on that area and then the whole
// chain from its first job. The reference model checks every completion
// against the three areas that ak_vit.rst section 6 allows for a killed
// save, and the test requires the refusal that the stopped save leaves.
class ak_test_vit_killed_save extends ak_tb_test;

  localparam int              OUT_BANK  = 6;
  localparam int              STATE_OFF = 780;
  localparam int              BITS      = 460;
  localparam bit [ADDR_W-1:0] MBOX      = 20'h1_1F40;

  function new(ak_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit        reached;
    bit [31:0] mbox[13];
    bit [31:0] data;
    int        compared = 0;
    int        differ   = 0;

    env.reset(4);
    env.sb.set_live(RGN_DTCM, 1);
    env.sb.set_live(RGN_BANK, 1);
    for (int n = 0; n < 13; n++) env.apb.poke(MBOX + ADDR_W'(4 * n), 32'h0);
    env.apb.poke(ak_tb_regs::ctx_reg(0, ak_tb_regs::CTX_WAKE), 32'h80);
    boot_program("vit_killed_save");

    // The abort instruction, then the restart woken by SW
    env.apb.poll(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_ABORTS), 32'hFFFF, 32'h1, 20000, reached);
    ak_tb_log::check(reached, "vit killed save: group 1 was not aborted by its program");
    if (!reached) return;
    env.apb.poll(ak_tb_regs::grp_reg(1, ak_tb_regs::GRP_STATUS), 32'h2, 32'h0, 50, reached);
    env.apb.poke(ak_tb_regs::POST, 32'h1);
    wait_state(ST_DONE, 20000, reached);
    if (!reached) return;

    for (int n = 0; n < 13; n++) env.apb.peek(MBOX + ADDR_W'(4 * n), mbox[n]);
    ak_tb_log::info($sformatf("vit killed save: abort after %0d polls, header 0x%08h", mbox[10], mbox[9]));
    ak_tb_log::check(mbox[8][31] && mbox[8][6:4] == 3'(CST_DONE), $sformatf(
                     "vit killed save: first job status word 0x%08h, expected done", mbox[8]));
    ak_tb_log::check(mbox[9][31:16] == 16'h0, $sformatf(
                     "vit killed save: the save had not begun when the program aborted (header 0x%08h)",
                     mbox[9]));
    ak_tb_log::check(mbox[0][31] && mbox[0][2:0] == 3'(UNIT_VIT) && mbox[0][6:4] == 3'(CST_ERROR), $sformatf(
                     "vit killed save: continue job on the killed save's area has status word 0x%08h, %s",
                     mbox[0], "expected refused because the save was stopped"));
    for (int j = 0; j < 3; j++) begin
      ak_tb_log::check(mbox[3 + j][31] && mbox[3 + j][6:4] == 3'(CST_DONE), $sformatf(
                       "vit killed save: job %0d of the restarted chain has status word 0x%08h", j,
                       mbox[3 + j]));
    end
    ak_tb_log::check(mbox[6] == 0 && mbox[7] == BITS, $sformatf(
                     "vit killed save: restarted chain decoded %0d bits with %0d errors, expected %0d and none",
                     mbox[7], mbox[6], BITS));

    // Output and state area against the model where it knows them
    for (int w = 0; w < STATE_OFF + 236; w++) begin
      bit [ADDR_W-1:0] addr = ak_tb_regs::bank_word(OUT_BANK, w);
      if (!env.model.word_known(addr)) continue;
      env.apb.peek(addr, data);
      compared++;
      if (data != env.model.read_word(addr)) begin
        if (differ < 4) ak_tb_log::info($sformatf("vit killed save: bank %0d word %0d is 0x%08h, model 0x%08h",
                                                  OUT_BANK, w, data, env.model.read_word(addr)));
        differ++;
      end
    end
    if (env.sb.need_model("bank comparison")) begin
      ak_tb_log::check(differ == 0 && compared >= (BITS + 31) / 32 + 236, $sformatf(
                       "vit killed save: %0d of %0d known words of the output bank differ from the model",
                       differ, compared));
    end
  endtask

endclass
