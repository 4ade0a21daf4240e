// =============================================================================
// tb_top_dma.svh : DMA tests of the top-level white-box testbench
// =============================================================================

  localparam logic [19:0] A_CTRL   = 20'h2_0004;
  localparam logic [19:0] A_STATUS = 20'h2_0008;
  localparam logic [19:0] A_ID     = 20'h2_0000;

  // Result status word of a DMA completion: valid, status, unit 5
  function automatic logic [31:0] dma_status(cpl_status_e status);
    return 32'h8000_0000 | (32'(status) << 4) | 32'(UNIT_DMA);
  endfunction

  function automatic logic [31:0] dma_pattern(logic [31:0] a);
    return {a[15:0], ~a[15:0]} ^ 32'h5A5A_0000;
  endfunction

  task automatic dma_expect_copy(logic [31:0] from, logic [31:0] to, int words, string what);
    int bad = 0;
    for (int e = 0; e < words; e++) begin
      if (u_axi.word_at(to + 32'(4 * e)) !== u_axi.word_at(from + 32'(4 * e)) && bad++ == 0) begin
        fail($sformatf("%s: word %0d at %08h is %08h, expected %08h", what, e, to + 32'(4 * e),
                       u_axi.word_at(to + 32'(4 * e)), u_axi.word_at(from + 32'(4 * e))));
      end
    end
  endtask

  // ===========================================================================
  // System memory to a bank and back, and a refused descriptor
  // ===========================================================================

  task automatic test_dma_move();
    logic [31:0] src = 32'h4000_0F80;
    logic [31:0] dst = 32'h4FFF_FF40;
    logic [31:0] word;
    int          words = 256;

    for (int e = 0; e < words; e++) u_axi.set_word(src + 32'(4 * e), dma_pattern(src + 32'(4 * e)));
    grp_setup(1, 32'h0, 0, 0);
    ctx_setup(0, 1);
    cfg_write(0, desc_w0(0, 0, words));
    cfg_write(1, desc_w1(3, int'(AM_LINEAR), 1));
    cfg_write(2, desc_w0(0, 0, words));
    cfg_write(3, desc_w1(3, int'(AM_LINEAR), 0));
    cfg_write('h20 / 4, src);
    cfg_write('h24 / 4, dst);
    cfg_write('h28 / 4, src + 32'h4);
    ctx_start(0);
    wait_mbox(6, 1);
    wait_cycles(20);

    if (mbox[1] !== dma_status(CST_DONE) || mbox[2] !== 32'(words)) begin
      fail($sformatf("to-bank completion %08h, result %0d", mbox[1], mbox[2]));
    end
    if (mbox[3] !== dma_status(CST_DONE) || mbox[4] !== 32'(words)) begin
      fail($sformatf("from-bank completion %08h, result %0d", mbox[3], mbox[4]));
    end
    if (mbox[5] !== dma_status(CST_ERROR)) fail($sformatf("refused descriptor completed %08h", mbox[5]));
    for (int e = 0; e < words; e += 17) begin
      bank_read(3, e, word);
      if (word !== dma_pattern(src + 32'(4 * e))) fail($sformatf("bank 3 word %0d = %08h", e, word));
    end
    dma_expect_copy(src, dst, words, "copy back");
    if (u_axi.word_at(dst + 32'(4 * words)) !== u_axi.word_at(32'(0))) begin
      // Untouched memory reads back the address pattern of the model
      if (u_axi.mem.exists(32'(dst + 32'(4 * words)) >> 4)) fail("word after the copy was written");
    end
    $display("DMA move: %0d read bursts, %0d write bursts", u_axi.reads, u_axi.writes);
  endtask

  // ===========================================================================
  // DR-09 with the DMA: an error on the first of eight bursts aborts the
  // false detect's group, and the real packet is received with its deadline
  // ===========================================================================

  task automatic test_dma_false_detect();
    logic [31:0] src = 32'h6000_0000;
    int unsigned real_first;
    int unsigned real_last;
    int unsigned time_at_restart;
    int          err_at_restart;
    logic [31:0] stat;

    grp_setup(1, DR09_DEADLINE, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_DETECT0));
    cfg_write('h3c / 4, 0);
    cfg_write(0, desc_w0(0, 0, 512));
    cfg_write(1, desc_w1(5, int'(AM_LINEAR), 1));
    cfg_write('h20 / 4, src);
    u_axi.err_lo   = src;
    u_axi.err_hi   = src + 32'd2047;
    u_axi.hold_ids = 16'h0001;
    cap_setup(0, 0, 2, 1, 16, 0);
    ctx_start(0);
    sample_gap = 1;
    stream_on  = 1'b1;
    wait_cycles(300);

    // False detect: the group starts eight reads, held at the subordinate
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    wait_mbox(1, 1);
    while (u_axi.reads_open() < 8) @(posedge clk);
    $display("false detect: %0d read bursts in flight", u_axi.reads_open());

    // Real trigger, held while the group owns the ring
    real_first = stream_index;
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    real_last = stream_index;
    apb_read(cap_reg(0, CAP_STAT), stat);
    if (!stat[4]) fail($sformatf("real trigger not held, CAP_STAT %08h", stat));

    // Every burst answers DECERR, slowly, so most answers come after the restart
    u_axi.ready_pct = 25;
    u_axi.hold_ids  = '0;
    wait_kill_end();
    time_at_restart = dut.time_now;
    err_at_restart  = u_axi.err_sent;
    wait_mbox(6, 1);
    while (u_axi.reads_open() != 0) @(posedge clk);
    wait_cycles(40);
    stream_on = 1'b0;

    $display("real trigger between samples %0d and %0d, received at index %0d", real_first, real_last, mbox[2]);
    if (mbox[7] !== 0) fail("the false detect's task continued past its wait");
    if (mbox[2] < real_first || mbox[2] > real_last) fail($sformatf("packet trigger index %0d outside %0d..%0d", mbox[2], real_first, real_last));
    if (mbox[5] !== stream_word(mbox[2])) fail($sformatf("trigger sample %08h, expected %08h", mbox[5], stream_word(mbox[2])));
    if (!mbox[3][0]) fail($sformatf("group not armed when the packet was received, GRP_STATUS %08h", mbox[3]));
    if (int'(mbox[4] - DR09_DEADLINE - time_at_restart) < 0 || int'(mbox[4] - DR09_DEADLINE) > int'(dut.time_now)) begin
      fail($sformatf("deadline %0d not armed by a detect after the abort (restart at %0d)", mbox[4], time_at_restart));
    end
    if (u_axi.err_sent != 8) fail($sformatf("%0d error bursts answered, expected 8", u_axi.err_sent));
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of the packet group");
    expect_reg(grp_reg(1, GRP_STATUS), 32'h7_0000, 32'h3_0000, "abort cause DMA");
    $display("eight DECERR bursts answered, %0d after the restart; one abort",
             u_axi.err_sent - err_at_restart);
    if (u_axi.err_sent - err_at_restart == 0) fail("no error response came after the restart");
  endtask

  // ===========================================================================
  // Reset in mid-traffic, and stop, idle and reset of the block alone, each
  // followed by an APB access in the first cycle after reset
  // ===========================================================================

  task automatic dma_loop_start();
    for (int k = 0; k < 8; k++) apb_write(A_MBOX + 20'(4 * k), 32'h0);
    foreach (mbox[i]) mbox[i] = '0;
    grp_setup(1, 32'h0, 0, 0);
    grp_setup(2, 32'h0, 0, 0);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    ctx_start(0);
    ctx_start(1);
  endtask

  task automatic dma_reset_now();
    logic [31:0] id;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    // The setup phase is presented in the first cycle after reset
    rst_n   <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= A_ID;
    pstrb   <= 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    id = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
    if (id !== 32'h414B_0100) fail($sformatf("ID read in the first cycle after reset: %08h", id));
    expect_reg(A_STATUS, 32'h2, 32'h2, "DMA idle after reset");
  endtask

  task automatic dma_traffic_check(string what);
    int unsigned runs_a;
    int unsigned runs_b;
    runs_a = mbox[2];
    runs_b = mbox[4];
    while (mbox[2] < runs_a + 3 || mbox[4] < runs_b + 3) @(posedge clk);
    if (mbox[1] !== dma_status(CST_DONE)) fail($sformatf("%s: to-bank completion %08h", what, mbox[1]));
    if (mbox[3] !== dma_status(CST_DONE)) fail($sformatf("%s: from-bank completion %08h", what, mbox[3]));
  endtask

  task automatic test_dma_reset();
    logic [31:0] src = 32'h3000_0FC0;
    logic [31:0] dst = 32'h3100_0000;
    logic [31:0] stat;
    int          words = 64;
    int          waited;

    for (int e = 0; e < words; e++) begin
      u_axi.set_word(src + 32'(4 * e), dma_pattern(src + 32'(4 * e)));
      bank_write(4, e, dma_pattern(dst + 32'(4 * e)));
    end
    cfg_write(0, desc_w0(0, 0, words));
    cfg_write(1, desc_w1(3, int'(AM_LINEAR), 1));
    cfg_write(2, desc_w0(0, 0, words));
    cfg_write(3, desc_w1(4, int'(AM_LINEAR), 0));
    cfg_write('h20 / 4, src);
    cfg_write('h24 / 4, dst);

    // Reset with bursts in flight; the subordinate is reset with the block
    // Reset with a write burst half sent and reads outstanding
    dma_loop_start();
    dma_traffic_check("before reset");
    u_axi.ready_pct = 30;
    while (!(u_axi.reads_open() != 0 && u_axi.aw_q.size() != 0 && u_axi.aw_q[0].beat != 0)) begin
      @(posedge clk);
    end
    $display("reset with %0d reads open and a write burst at beat %0d of %0d", u_axi.reads_open(),
             u_axi.aw_q[0].beat, u_axi.aw_q[0].len);
    dma_reset_now();
    u_axi.ready_pct = 80;
    dma_loop_start();
    dma_traffic_check("after reset");
    for (int e = 0; e < words; e++) begin
      logic [31:0] word;
      bank_read(3, e, word);
      if (word !== dma_pattern(src + 32'(4 * e))) begin
        fail($sformatf("bank 3 word %0d after reset is %08h", e, word));
        break;
      end
    end
    for (int e = 0; e < words; e++) begin
      if (u_axi.word_at(dst + 32'(4 * e)) !== dma_pattern(dst + 32'(4 * e))) begin
        fail($sformatf("bank 4 word %0d reached memory as %08h", e, u_axi.word_at(dst + 32'(4 * e))));
        break;
      end
    end

    // Stop, wait for idle, then reset the block alone
    while (u_axi.reads_open() + u_axi.writes_open() == 0) @(posedge clk);
    apb_write(A_CTRL, 32'h1);
    waited = 0;
    do begin
      apb_read(A_STATUS, stat);
      waited++;
    end while (!stat[1] && waited < 1000);
    if (!stat[1]) fail("DMA never idle after DMA_STOP");
    wait_cycles(50);
    if (u_axi.reads_open() + u_axi.writes_open() != 0) begin
      fail($sformatf("subordinate holds %0d reads and %0d writes at DMA idle", u_axi.reads_open(),
                     u_axi.writes_open()));
    end
    if (awvalid || arvalid || wvalid) fail("AXI offered a transfer while stopped and idle");
    $display("stopped and idle after %0d status reads", waited);
    axi_alone = 1'b1;
    dma_reset_now();
    axi_alone = 1'b0;
    dma_loop_start();
    dma_traffic_check("after the quiesced reset");
    if (u_axi.protocol_errors != 0) fail("subordinate saw protocol errors");
  endtask

  // ===========================================================================
  // DR-11: abort with eight reads in flight while another context's DMA runs
  // ===========================================================================

  task automatic test_dma_abort8();
    logic [31:0] src_a = 32'h5000_0000;
    logic [31:0] src_b = 32'h5100_0F00;
    logic [31:0] word;
    int unsigned start;
    int          issued;
    int          in_flight;
    int          other_bursts;
    int          words = 1024;

    for (int e = 0; e < words; e++) u_axi.set_word(src_b + 32'(4 * e), dma_pattern(src_b + 32'(4 * e)));
    grp_setup(1, 32'h0, 0, 0);
    grp_setup(2, 32'h0, 0, 0);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    cfg_write(0, desc_w0(0, 0, 0));
    cfg_write(1, desc_w1(3, int'(AM_LINEAR), 1));
    cfg_write(2, desc_w0(0, 0, 0));
    cfg_write(3, desc_w1(4, int'(AM_LINEAR), 1));
    cfg_write('h20 / 4, src_a);
    cfg_write('h24 / 4, src_b);
    u_axi.hold_ids = 16'h0001;
    ctx_start(0);
    ctx_start(1);
    wait_mbox(1, 1);
    while (u_axi.reads_open() < 8) @(posedge clk);

    // The other context's read waits for a slot
    post_sw(1);
    wait_mbox(2, 1);
    wait_cycles(30);
    if (u_axi.reads_by_id[1] != 0) fail("second read issued with eight reads in flight");

    issued    = u_axi.reads_by_id[1];
    in_flight = u_axi.reads_open();
    start     = cycle;
    abort_group(1);
    while (cycle - start < 64) @(posedge clk);
    other_bursts = u_axi.reads_by_id[1] - issued;
    $display("abort with %0d reads in flight: the other context issued %0d bursts in the next 64 cycles",
             in_flight, other_bursts);
    if (in_flight < 8) fail($sformatf("only %0d reads in flight at the abort", in_flight));
    if (other_bursts == 0) fail("other context issued no read within 64 cycles of the abort");
    u_axi.hold_ids = '0;
    wait_mbox(6, 1);
    if (mbox[3] !== dma_status(CST_DONE)) fail($sformatf("other context's read completed %08h", mbox[3]));
    for (int e = 0; e < words; e += 31) begin
      bank_read(4, e, word);
      if (word !== dma_pattern(src_b + 32'(4 * e))) fail($sformatf("bank 4 word %0d = %08h", e, word));
    end
    while (u_axi.reads_open() != 0) @(posedge clk);
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of the first group");
    expect_reg(grp_reg(2, GRP_ABORTS), 32'hFFFF, 32'h0, "aborts of the other group");
  endtask

  // ===========================================================================
  // DR-16: write responses owed to an aborted burst, one of them DECERR,
  // arrive after the restarted task's new write on the same ID
  // ===========================================================================

  task automatic test_dma_late_b();
    logic [31:0] old_dst = 32'h7000_0000;
    logic [31:0] new_dst = 32'h7100_0000;
    int          words = 128;
    int          old_writes;

    for (int e = 0; e < words; e++) bank_write(3, e, dma_pattern(new_dst + 32'(4 * e)));
    grp_setup(1, 32'h0, 0, 0);
    ctx_setup(0, 1, 16'(1 << EV_SW));
    cfg_write('h3c / 4, 0);
    cfg_write(0, desc_w0(0, 0, words));
    cfg_write(1, desc_w1(3, int'(AM_LINEAR), 0));
    cfg_write('h20 / 4, old_dst);
    cfg_write('h24 / 4, new_dst);
    u_axi.err_lo   = old_dst;
    u_axi.err_hi   = old_dst + 32'd15;
    u_axi.hold_ids = 16'h0001;
    ctx_start(0);
    wait_mbox(1, 1);

    // Every write burst sent, every response held
    while (u_axi.writes < 2) @(posedge clk);
    wait_cycles(20);
    old_writes = u_axi.writes;
    abort_group(1);
    wait_kill_end();
    post_sw(0);

    // The restarted task's write is sent, its response waits behind the old
    wait_mbox(2, 1);
    while (u_axi.writes < old_writes + 2) @(posedge clk);
    wait_cycles(40);
    if (mbox[6] !== 0) fail("new write completed while the old responses were held");
    u_axi.hold_ids = '0;
    wait_mbox(6, 1);
    wait_cycles(40);
    if (mbox[3] !== dma_status(CST_DONE)) fail($sformatf("new write completed %08h", mbox[3]));
    if (mbox[7] !== 0) fail("the aborted task continued past its wait");

    for (int e = 0; e < words; e++) begin
      if (u_axi.word_at(new_dst + 32'(4 * e)) !== dma_pattern(new_dst + 32'(4 * e))) begin
        fail($sformatf("new write word %0d is %08h", e, u_axi.word_at(new_dst + 32'(4 * e))));
        break;
      end
    end
    if (u_axi.err_sent != 1) fail($sformatf("%0d error responses sent, expected 1", u_axi.err_sent));
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of the group");
    $display("late responses: %0d old write bursts, the DECERR among them discarded", old_writes);
  endtask
