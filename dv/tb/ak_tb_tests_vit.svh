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

  localparam int                OUT_BANK   = 6;
  localparam int                REC_BANK   = 7;
  localparam int                NUM_JOBS   = 3;
  localparam int                MBOX_WORDS = 17;
  localparam int                LIMIT      = 1000;
  localparam bit [ADDR_W-1:0]   VIT_MBOX   = 20'h1_1F40;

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
