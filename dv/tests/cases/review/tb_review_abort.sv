// =============================================================================
// tb_review_abort.sv : abort of a group met by its own register stores
// =============================================================================

`timescale 1ns / 1ps

module tb_review_abort;

  import ak_pkg::*;

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam logic [19:0] A_MBOX = 20'h1_1800;
  localparam logic [19:0] A_POST = 20'h2_001C;
  localparam logic [19:0] A_CTX = 20'h2_0100;
  localparam logic [19:0] A_GRP = 20'h2_0400;
  localparam logic [19:0] A_BANK_STAT = 20'h2_0A00;
  localparam int CTX_CTRL = 'h00;
  localparam int CTX_PC = 'h08;
  localparam int CTX_SP = 'h0C;
  localparam int CTX_GROUP = 'h10;
  localparam int CTX_WAKE = 'h14;
  localparam int GRP_DEADLINE = 'h00;
  localparam int GRP_SCHED = 'h04;
  localparam int GRP_STATUS = 'h0C;
  localparam int GRP_MISSES = 'h10;
  localparam int GRP_ABORTS = 'h14;
  localparam int GRP_CMD = 'h1C;
  localparam logic [31:0] ARM_ADDR = 32'h2_043C;
  localparam int EV_SW = 7;
  localparam int RUNS = 48;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int          errors = 0;


  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $error("watchdog: still running after %0d cycles", cycle);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                            psel = 1'b0;
  logic                            penable = 1'b0;
  logic                            pwrite = 1'b0;
  logic [        19:0]             paddr = '0;
  logic [        31:0]             pwdata = '0;
  logic [         3:0]             pstrb = '0;
  logic                            pready;
  logic [        31:0]             prdata;
  logic                            pslverr;
  logic [NUM_GAIN-1:0][GAIN_W-1:0] gain_word;
  logic                            gain_strobe;
  logic                            irq;
  logic                            awvalid;
  logic [         3:0]             awid;
  logic [        31:0]             awaddr;
  logic [         7:0]             awlen;
  logic [         2:0]             awsize;
  logic [         1:0]             awburst;
  logic                            wvalid;
  logic [       127:0]             wdata;
  logic [        15:0]             wstrb;
  logic                            wlast;
  logic                            bready;
  logic                            arvalid;
  logic [         3:0]             arid;
  logic [        31:0]             araddr;
  logic [         7:0]             arlen;
  logic [         2:0]             arsize;
  logic [         1:0]             arburst;
  logic                            rready;

  ak_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid('0),
      .i_sample_i    ('0),
      .i_sample_q    ('0),
      .o_gain_word   (gain_word),
      .o_gain_strobe (gain_strobe),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (pwrite),
      .i_apb_paddr   (paddr),
      .i_apb_pwdata  (pwdata),
      .i_apb_pstrb   (pstrb),
      .i_apb_pprot   (3'b000),
      .o_apb_pready  (pready),
      .o_apb_prdata  (prdata),
      .o_apb_pslverr (pslverr),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (1'b0),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (1'b0),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (bready),
      .i_axi_bid     ('0),
      .i_axi_bresp   ('0),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (1'b0),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (rready),
      .i_axi_rid     ('0),
      .i_axi_rdata   ('0),
      .i_axi_rresp   ('0),
      .i_axi_rlast   (1'b0),
      .o_irq         (irq)
  );

  // ===========================================================================
  // APB
  // ===========================================================================

  task automatic apb(bit write, logic [19:0] addr, logic [31:0] data, output logic [31:0] rdata);
    int waited = 0;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > 500) begin
        fail($sformatf("APB access to %05h never completed", addr));
        break;
      end
    end while (!pready);
    rdata = prdata;
    if (pslverr) fail($sformatf("APB access to %05h: PSLVERR", addr));
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(logic [19:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    apb(1, addr, data, rdata);
  endtask

  task automatic apb_read(logic [19:0] addr, output logic [31:0] data);
    apb(0, addr, '0, data);
  endtask

  function automatic logic [19:0] ctx_reg(int ctx, int offset);
    return A_CTX + 20'(ctx * 'h40 + offset);
  endfunction

  function automatic logic [19:0] grp_reg(int group, int offset);
    return A_GRP + 20'(group * 'h20 + offset);
  endfunction

  task automatic load_program(string path);
    int          fd;
    int          words = 0;
    logic [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open program %s", path));
      return;
    end
    while ($fscanf(
        fd, "%h", word
    ) == 1) begin
      apb_write(20'(words * 4), word);
      words++;
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Trace monitor
  // ===========================================================================

  // Cycle of t0 and of the restart, and the arm stores retired between them
  int unsigned t0 = 0;
  int unsigned t_restart = 0;
  int unsigned arm_after_t0 = 0;
  int unsigned arm_last = 0;
  int unsigned arm_offsets        [int];
  int unsigned restart_offsets    [int];
  bit          in_sequence = 1'b0;
  int unsigned restarts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.abort_trace.first_valid && dut.abort_trace.first_groups[1]) begin
        t0 <= cycle;
        in_sequence <= 1'b1;
        arm_after_t0 <= 0;
      end
      if (dut.abort_trace.restart_valid && dut.abort_trace.restart_groups[1]) begin
        t_restart   <= cycle;
        in_sequence <= 1'b0;
        restart_offsets[cycle-t0]++;
        restarts <= restarts + 1;
      end
      if (dut.retire_trace.valid && dut.retire_trace.mem_we && 32'(dut.retire_trace.mem_addr) == ARM_ADDR) begin
        arm_last <= cycle;
        if (in_sequence) begin
          arm_after_t0 <= arm_after_t0 + 1;
          arm_offsets[cycle-t0]++;
        end
      end
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  // Abort group 1 and wait for the restart of its sequence
  task automatic wait_restart(int run);
    int unsigned seen = restarts;
    apb_write(grp_reg(1, GRP_CMD), 32'h4);
    while (restarts == seen) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic test_arm_store();
    logic [31:0] data;
    logic [31:0] beat;
    automatic int armed_runs = 0;
    automatic int late_runs = 0;

    // Group 1 with a deadline far beyond the test, context 0 waiting for SW
    apb_write(grp_reg(1, GRP_DEADLINE), 32'h00F0_0000);
    apb_write(grp_reg(1, GRP_SCHED), 32'h11);
    apb_write(ctx_reg(0, CTX_PC), 32'h0);
    apb_write(ctx_reg(0, CTX_SP), 32'h0001_1F00);
    apb_write(ctx_reg(0, CTX_GROUP), 32'h1);
    apb_write(ctx_reg(0, CTX_WAKE), 32'(1 << EV_SW));
    apb_write(A_MBOX + 4, 32'h0);
    apb_write(ctx_reg(0, CTX_CTRL), 32'h1);

    for (int run = 0; run < RUNS; run++) begin
      // Let the loop run, then abort at a moving offset
      do apb_read(A_MBOX + 4, beat); while (beat == 0);
      apb_read(grp_reg(1, GRP_STATUS), data);
      if (!data[0])
        fail($sformatf("run %0d: the arm stores of the loop left group 1 unarmed", run));
      repeat (run % 11) @(posedge clk);
      wait_restart(run);
      repeat (4) @(posedge clk);

      // Section 8: the deadlines of the aborted group are disarmed, and the
      // restarted context is WAITING, so nothing of the group arms it again
      apb_read(grp_reg(1, GRP_STATUS), data);
      if (arm_after_t0 != 0) late_runs++;
      if (data[0]) begin
        armed_runs++;
        fail($sformatf(
             {
               "run %0d: group 1 ARMED after its abort restart (t0 %0d, restart %0d,",
               " %0d arm stores retired between them, last at %0d)"
             },
             run,
             t0,
             t_restart,
             arm_after_t0,
             arm_last
             ));
      end
      apb_read(grp_reg(1, GRP_ABORTS), data);
      if (data[15:0] != 16'(run + 1)) fail($sformatf("run %0d: GRP_ABORTS %0d", run, data[15:0]));

      // Next run
      apb_write(A_MBOX + 4, 32'h0);
      apb_write(A_POST, 32'h1);
    end

    $display(
        "arm stores retired between t0 and the restart in %0d of %0d runs, group armed after %0d",
        late_runs, RUNS, armed_runs);
    $display("arm store records by cycles after t0: %p, restarts by cycles after t0: %p",
             arm_offsets, restart_offsets);
    if (late_runs == 0) fail("no run met an accepted arm store at the first kill cycle");
  endtask


  // Records of context 0 after the restart of group 1 and before its next post
  bit          quiet_window = 1'b0;
  int unsigned quiet_records = 0;

  always @(posedge clk) begin
    if (rst_n && quiet_window && dut.retire_trace.valid && dut.retire_trace.ctx == 0) begin
      quiet_records <= quiet_records + 1;
      $display("cycle %0d: context 0 record at pc %08h after its restart, rd x%0d = %08h", cycle,
               dut.retire_trace.pc, dut.retire_trace.rd, dut.retire_trace.rd_value);
    end
  end

  // A divide of context 0 whose yield has retired and its quotient not
  // (ak_ctl.rst section 8) is in the divider or on its way back
  bit          div_pending = 1'b0;
  int unsigned div_hits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.retire_trace.valid && dut.retire_trace.ctx == 0) begin
        if (dut.retire_trace.insn == 32'h0000_000B) div_pending <= 1'b1;
        if (dut.retire_trace.insn[6:0] == 7'h33 && dut.retire_trace.insn[31:25] == 7'h01 &&
            dut.retire_trace.insn[14:12] == 3'd4) begin
          div_pending <= 1'b0;
        end
      end
      if (dut.abort_trace.first_valid && dut.abort_trace.first_groups[1] && div_pending) begin
        div_hits <= div_hits + 1;
      end
      if (dut.abort_trace.restart_valid && dut.abort_trace.restart_groups[1]) div_pending <= 1'b0;
    end
  end

  task automatic setup_ctx(int ctx, int group, int prio);
    apb_write(grp_reg(group, GRP_DEADLINE), 32'h00F0_0000);
    apb_write(grp_reg(group, GRP_SCHED), 32'((prio << 4) | 1));
    apb_write(ctx_reg(ctx, CTX_PC), 32'(ctx * 4));
    apb_write(ctx_reg(ctx, CTX_SP), 32'h0001_1F00 - 32'(ctx * 'h20));
    apb_write(ctx_reg(ctx, CTX_GROUP), 32'(group));
    apb_write(ctx_reg(ctx, CTX_WAKE), 32'(1 << EV_SW));
  endtask

  // A divide of context 0 is in the divider, or its quotient in the pipeline,
  // when group 1 is aborted; context 1 of group 2 divides between its turns
  task automatic test_div_abort();
    logic [31:0] beat_a;
    logic [31:0] beat_b;
    logic [31:0] last_b;
    logic [31:0] data;
    for (int k = 1; k <= 4; k++) apb_write(A_MBOX + 20'(4 * k), 32'h0);
    setup_ctx(0, 1, 1);
    setup_ctx(1, 2, 1);
    apb_write(ctx_reg(0, CTX_CTRL), 32'h1);
    apb_write(ctx_reg(1, CTX_CTRL), 32'h1);

    for (int run = 0; run < RUNS; run++) begin
      do apb_read(A_MBOX + 4, beat_a); while (beat_a == 0);
      apb_read(A_MBOX + 12, last_b);
      repeat (run % 37) @(posedge clk);
      wait_restart(run);
      quiet_window = 1'b1;
      repeat (80) @(posedge clk);
      quiet_window = 1'b0;

      // Section 8 and ak_ctl.rst 5.4: the divide of the parked context is
      // dropped, so nothing of context 0 retires while it waits for SW
      if (quiet_records != 0) begin
        fail($sformatf(
             "run %0d: %0d records of context 0 after its restart (t0 %0d, restart %0d)",
             run,
             quiet_records,
             t0,
             t_restart
             ));
      end
      quiet_records = 0;
      apb_read(A_MBOX + 8, data);
      if (data != 0) fail($sformatf("run %0d: context 0 quotient %08h", run, data));
      apb_read(A_MBOX + 16, data);
      if (data != 0) fail($sformatf("run %0d: context 1 quotient %08h", run, data));
      apb_read(A_MBOX + 12, beat_b);
      if (beat_b == last_b)
        fail($sformatf("run %0d: context 1 made no progress around the abort", run));
      apb_read(grp_reg(2, GRP_ABORTS), data);
      if (data[15:0] != 0) fail($sformatf("run %0d: group 2 aborted", run));

      apb_write(A_MBOX + 4, 32'h0);
      apb_write(A_POST, 32'h1);
    end
    $display("a divide of context 0 was in flight at the first kill cycle in %0d of %0d runs",
             div_hits, RUNS);
    if (div_hits == 0) fail("no run met a divide in flight");
  endtask

  // Context 0 of group 1 claims, uses and releases bank 12 in a loop and is
  // aborted at a moving offset; then context 1 of group 2 takes the bank
  task automatic test_own_abort();
    logic [31:0] beat;
    logic [31:0] stat;
    logic [31:0] data;
    int          waited;
    for (int k = 1; k <= 4; k++) apb_write(A_MBOX + 20'(4 * k), 32'h0);
    setup_ctx(0, 1, 1);
    setup_ctx(1, 2, 1);
    apb_write(ctx_reg(0, CTX_CTRL), 32'h1);
    apb_write(ctx_reg(1, CTX_CTRL), 32'h1);
    apb_write(A_POST, 32'h1);

    for (int run = 0; run < RUNS; run++) begin
      do apb_read(A_MBOX + 4, beat); while (beat == 0);
      repeat (run % 23) @(posedge clk);
      wait_restart(run);
      repeat (40) @(posedge clk);

      // Section 8: the bank held by group 1 has gone home (FREE) and no
      // ticket of the aborted group is left
      apb_read(A_BANK_STAT + 20'(12 * 8), stat);
      if (stat[6:5] != 2'd0 || stat[14:13] != 2'd0 || stat[26:24] != stat[30:28]) begin
        fail($sformatf("run %0d: bank 12 status %08h after the restart (t0 %0d)", run, stat, t0));
      end

      // Another group claims and uses the bank
      apb_write(A_POST, 32'h2);
      waited = 0;
      do begin
        apb_read(A_MBOX + 12, data);
        waited++;
      end while (data != 32'(run + 1) && waited < 200);
      if (data != 32'(run + 1)) begin
        fail($sformatf(
             "run %0d: context 1 did not get bank 12 after the abort (count %0d)", run, data));
      end
      apb_read(A_MBOX + 16, data);
      if (data != 0) fail($sformatf("run %0d: context 1 read back %08h", run, data));
      apb_read(ctx_reg(1, 'h20), data);
      if (data[3:0] != 0) fail($sformatf("run %0d: context 1 fault cause %0d", run, data[3:0]));
      apb_read(grp_reg(2, GRP_ABORTS), data);
      if (data[15:0] != 0) fail($sformatf("run %0d: group 2 aborted", run));

      apb_write(A_MBOX + 4, 32'h0);
      apb_write(A_POST, 32'h1);
    end
  endtask

  // Groups 1 and 2 each claim, use and release their own bank; group 1 is
  // aborted, and group 2 a moving number of cycles later, so that its
  // request lands in the same or in the next sequence
  int unsigned first_cycles[$];

  always @(posedge clk) begin
    if (rst_n && dut.abort_trace.first_valid) first_cycles.push_back(cycle);
  end

  task automatic test_own_pair();
    logic [31:0] beat;
    logic [31:0] stat;
    logic [31:0] data;
    int unsigned seen;
    for (int k = 1; k <= 4; k++) apb_write(A_MBOX + 20'(4 * k), 32'h0);
    setup_ctx(0, 1, 1);
    setup_ctx(1, 2, 1);
    apb_write(ctx_reg(0, CTX_CTRL), 32'h1);
    apb_write(ctx_reg(1, CTX_CTRL), 32'h1);
    apb_write(A_POST, 32'h3);

    for (int run = 0; run < RUNS; run++) begin
      apb_write(A_MBOX + 4, 32'h0);
      apb_write(A_MBOX + 12, 32'h0);
      do apb_read(A_MBOX + 4, beat); while (beat == 0);
      do apb_read(A_MBOX + 12, beat); while (beat == 0);
      seen = restarts;
      first_cycles.delete();
      apb_write(grp_reg(1, GRP_CMD), 32'h4);
      repeat (run % 31) @(posedge clk);
      apb_write(grp_reg(2, GRP_CMD), 32'h4);
      repeat (150) @(posedge clk);

      // Both groups aborted exactly once more, their banks home, no ticket left
      for (int g = 1; g <= 2; g++) begin
        apb_read(grp_reg(g, GRP_ABORTS), data);
        if (data[15:0] != 16'(run + 1))
          fail($sformatf("run %0d: group %0d aborts %0d", run, g, data[15:0]));
        apb_read(A_BANK_STAT + 20'((11 + g) * 8), stat);
        if (stat[6:5] != 2'd0 || stat[14:13] != 2'd0 || stat[26:24] != stat[30:28]) begin
          fail($sformatf("run %0d: bank %0d status %08h after the aborts", run, 11 + g, stat));
        end
      end
      apb_read(A_MBOX + 8, data);
      if (data != 0) fail($sformatf("run %0d: context 0 read back %08h", run, data));
      apb_read(A_MBOX + 16, data);
      if (data != 0) fail($sformatf("run %0d: context 1 read back %08h", run, data));
      $display("run %0d: %0d sequences, first cycles %p", run, first_cycles.size(), first_cycles);
      apb_write(A_POST, 32'h3);
    end
  endtask

  // Context 0 (group 1) posts context 1 (group 2, higher priority) and yields
  // to it every few cycles; group 1 is aborted at a moving offset
  int unsigned yield_hits = 0;
  int unsigned last_yield = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.retire_trace.valid && dut.retire_trace.ctx == 0 && dut.retire_trace.insn == 32'h0000_000B) begin
        last_yield <= cycle;
      end
      if (dut.abort_trace.first_valid && dut.abort_trace.first_groups[1] && cycle - last_yield <= 3) begin
        yield_hits <= yield_hits + 1;
      end
    end
  end

  task automatic test_yield_abort();
    logic [31:0] beat;
    logic [31:0] last_b;
    logic [31:0] data;
    for (int k = 1; k <= 4; k++) apb_write(A_MBOX + 20'(4 * k), 32'h0);
    setup_ctx(0, 1, 1);
    setup_ctx(1, 2, 3);
    apb_write(ctx_reg(0, CTX_CTRL), 32'h1);
    apb_write(ctx_reg(1, CTX_CTRL), 32'h1);

    for (int run = 0; run < RUNS; run++) begin
      do apb_read(A_MBOX + 4, beat); while (beat == 0);
      repeat (run % 13) @(posedge clk);
      wait_restart(run);
      apb_read(A_MBOX + 12, last_b);
      quiet_window = 1'b1;
      repeat (60) @(posedge clk);
      quiet_window = 1'b0;
      if (quiet_records != 0) begin
        fail($sformatf(
             "run %0d: %0d records of context 0 after its restart (t0 %0d, restart %0d)",
             run,
             quiet_records,
             t0,
             t_restart
             ));
      end
      quiet_records = 0;

      // Group 2 untouched: no abort, no fault, and it runs again on a post
      apb_read(grp_reg(2, GRP_ABORTS), data);
      if (data[15:0] != 0) fail($sformatf("run %0d: group 2 aborted", run));
      apb_read(ctx_reg(1, 'h20), data);
      if (data[3:0] != 0) fail($sformatf("run %0d: context 1 fault cause %0d", run, data[3:0]));
      apb_read(A_MBOX + 16, data);
      if (data != 0) fail($sformatf("run %0d: context 1 read back %08h", run, data));
      apb_write(A_POST, 32'h2);
      repeat (30) @(posedge clk);
      apb_read(A_MBOX + 12, beat);
      if (beat == last_b) fail($sformatf("run %0d: context 1 did not run on its post", run));
      apb_read(grp_reg(1, GRP_ABORTS), data);
      if (data[15:0] != 16'(run + 1))
        fail($sformatf("run %0d: group 1 aborts %0d", run, data[15:0]));

      apb_write(A_MBOX + 4, 32'h0);
      apb_write(A_POST, 32'h1);
    end
    $display(
        "the first kill cycle came within 3 cycles of a yield record of context 0 in %0d of %0d runs",
        yield_hits, RUNS);
  endtask

  initial begin
    string prog;
    string test;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!$value$plusargs("prog=%s", prog)) fail("no +prog");
    if (!$value$plusargs("test=%s", test)) test = "none";
    load_program(prog);
    case (test)
      "arm_store":   test_arm_store();
      "div_abort":   test_div_abort();
      "own_abort":   test_own_abort();
      "own_pair":    test_own_pair();
      "yield_abort": test_yield_abort();
      default:       fail($sformatf("unknown test %s", test));
    endcase
    if (errors == 0) $display("PASS %s after %0d cycles", test, cycle);
    else $error("FAIL %s: %0d errors", test, errors);
    $finish;
  end

endmodule
