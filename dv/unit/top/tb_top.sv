// =============================================================================
// tb_top.sv : white-box integration tests of ak_top
// =============================================================================

`timescale 1ns / 1ps

module tb_top;

  import ak_pkg::*;

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam logic [19:0] A_DTCM      = 20'h1_0000;
  localparam logic [19:0] A_CFG       = 20'h1_1000;
  localparam logic [19:0] A_MBOX      = 20'h1_1800;
  localparam logic [19:0] A_POST      = 20'h2_001C;
  localparam logic [19:0] A_IRQ       = 20'h2_0010;
  localparam logic [19:0] A_CTX       = 20'h2_0100;
  localparam logic [19:0] A_GRP       = 20'h2_0400;
  localparam logic [19:0] A_CAP       = 20'h2_0900;
  localparam logic [19:0] A_BANK_STAT = 20'h2_0A00;
  localparam logic [19:0] A_BANK      = 20'h8_0000;

  localparam int CTX_CTRL      = 'h00;
  localparam int CTX_PC        = 'h08;
  localparam int CTX_SP        = 'h0C;
  localparam int CTX_GROUP     = 'h10;
  localparam int CTX_WAKE      = 'h14;
  localparam int CTX_FAULT     = 'h20;
  localparam int CTX_JOBS      = 'h2C;

  localparam int GRP_DEADLINE  = 'h00;
  localparam int GRP_SCHED     = 'h04;
  localparam int GRP_STATUS    = 'h0C;
  localparam int GRP_ABORTS    = 'h14;
  localparam int GRP_CMD       = 'h1C;

  localparam int CAP_CTRL      = 'h00;
  localparam int CAP_CFG       = 'h04;
  localparam int CAP_BANKS     = 'h08;
  localparam int CAP_PRE       = 'h0C;
  localparam int CAP_WMARK     = 'h10;
  localparam int CAP_TRIG      = 'h14;
  localparam int CAP_STAT      = 'h2C;

  localparam int MBOX_WORDS    = 256;
  localparam int MBOX_ROUND    = 15;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned max_cycles;
  int          errors = 0;
  string       test;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("watchdog: test %s still running after %0d cycles", test, max_cycles);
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

  logic [NUM_SPORT-1:0]             sample_valid = '0;
  logic [NUM_SPORT-1:0][ ADC_W-1:0] sample_i = '0;
  logic [NUM_SPORT-1:0][ ADC_W-1:0] sample_q = '0;
  logic [ NUM_GAIN-1:0][GAIN_W-1:0] gain_word;
  logic                             gain_strobe;
  logic                             psel = 1'b0;
  logic                             penable = 1'b0;
  logic                             pwrite = 1'b0;
  logic [         19:0]             paddr = '0;
  logic [         31:0]             pwdata = '0;
  logic [          3:0]             pstrb = '0;
  logic                             pready;
  logic [         31:0]             prdata;
  logic                             pslverr;
  logic                             irq;
  logic                             awvalid;
  logic [          3:0]             awid;
  logic [         31:0]             awaddr;
  logic [          7:0]             awlen;
  logic [          2:0]             awsize;
  logic [          1:0]             awburst;
  logic                             wvalid;
  logic [        127:0]             wdata;
  logic [         15:0]             wstrb;
  logic                             wlast;
  logic                             bready;
  logic                             arvalid;
  logic [          3:0]             arid;
  logic [         31:0]             araddr;
  logic [          7:0]             arlen;
  logic [          2:0]             arsize;
  logic [          1:0]             arburst;
  logic                             rready;
  logic                             awready;
  logic                             wready;
  logic                             bvalid;
  logic [          3:0]             bid;
  logic [          1:0]             bresp;
  logic                             arready;
  logic                             rvalid;
  logic [          3:0]             rid;
  logic [        127:0]             rdata;
  logic [          1:0]             rresp;
  logic                             rlast;

  ak_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sample_valid(sample_valid),
      .i_sample_i    (sample_i),
      .i_sample_q    (sample_q),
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
      .i_axi_awready (awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (bresp),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .o_irq         (irq)
  );

  // System memory behind the AXI manager, reset with the block unless a test
  // resets the block alone
  logic axi_alone = 1'b0;

  tb_axi_sub u_axi (
      .clk    (clk),
      .rst_n  (rst_n || axi_alone),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // ===========================================================================
  // APB
  // ===========================================================================

  task automatic apb(bit write, logic [19:0] addr, logic [31:0] data, logic [3:0] strobe,
                     output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strobe : 4'h0;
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
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(logic [19:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    apb(1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("APB write %05h = %08h: PSLVERR", addr, data));
  endtask

  task automatic apb_read(logic [19:0] addr, output logic [31:0] data);
    bit err;
    apb(0, addr, '0, 4'h0, data, err);
    if (err) fail($sformatf("APB read %05h: PSLVERR", addr));
  endtask

  function automatic logic [19:0] ctx_reg(int ctx, int offset);
    return A_CTX + 20'(ctx * 'h40 + offset);
  endfunction

  function automatic logic [19:0] grp_reg(int group, int offset);
    return A_GRP + 20'(group * 'h20 + offset);
  endfunction

  function automatic logic [19:0] cap_reg(int chan, int offset);
    return A_CAP + 20'(chan * 'h40 + offset);
  endfunction

  function automatic logic [19:0] bank_addr(int bank, int word);
    return A_BANK + 20'(bank * 'h1000 + word * 4);
  endfunction

  // ===========================================================================
  // Program, contexts, groups, banks
  // ===========================================================================

  int prog_words = 0;

  task automatic load_program(string path);
    int          fd;
    logic [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open program %s", path));
      return;
    end
    while ($fscanf(fd, "%h", word) == 1) begin
      apb_write(20'(prog_words * 4), word);
      prog_words++;
    end
    $fclose(fd);
    $display("program %s: %0d words", path, prog_words);
  endtask

  // Context c starts at 4c, the program's entry table
  task automatic ctx_setup(int ctx, int group, logic [15:0] wake = '0);
    apb_write(ctx_reg(ctx, CTX_PC), 32'(ctx * 4));
    apb_write(ctx_reg(ctx, CTX_SP), 32'(A_DTCM) + 32'h1F00 - 32'(ctx * 'h20));
    apb_write(ctx_reg(ctx, CTX_GROUP), 32'(group));
    apb_write(ctx_reg(ctx, CTX_WAKE), 32'(wake));
  endtask

  task automatic ctx_start(int ctx);
    apb_write(ctx_reg(ctx, CTX_CTRL), 32'h1);
  endtask

  task automatic grp_setup(int group, logic [31:0] deadline, int cls, int prio);
    apb_write(grp_reg(group, GRP_DEADLINE), deadline);
    apb_write(grp_reg(group, GRP_SCHED), 32'((prio << 4) | cls));
  endtask

  task automatic bank_write(int bank, int word, logic [31:0] data);
    apb_write(bank_addr(bank, word), data);
  endtask

  task automatic bank_read(int bank, int word, output logic [31:0] data);
    apb_read(bank_addr(bank, word), data);
  endtask

  task automatic cfg_write(int index, logic [31:0] data);
    apb_write(A_CFG + 20'(index * 4), data);
  endtask

  task automatic post_sw(int ctx);
    apb_write(A_POST, 32'(1 << ctx));
  endtask

  function automatic owner_t bank_owner(int bank);
    return dut.bank_stat[bank].owner;
  endfunction

  function automatic string owner_text(owner_t owner);
    case (owner.kind)
      OWN_FREE:  return "FREE";
      OWN_GROUP: return $sformatf("group %0d", owner.id);
      OWN_CHAN:  return $sformatf("channel %0d", owner.id);
      default:   return "?";
    endcase
  endfunction

  task automatic wait_bank_free(int bank);
    logic [31:0] stat;
    do begin
      apb_read(A_BANK_STAT + 20'(bank * 8), stat);
    end while (stat[6:5] != 2'd0 || stat[26:24] != stat[30:28]);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // ===========================================================================
  // Mailbox: program stores to A_MBOX as seen in the retire trace
  // ===========================================================================

  logic [31:0] mbox[MBOX_WORDS];
  int unsigned retired[NUM_CTX];

  bit trace_on;

  always @(posedge clk) begin
    if (rst_n && trace_on) begin
      if (dut.retire_trace.valid) begin
        $display("%0d: retire ctx %0d pc %h insn %h rd %0d=%h", cycle, dut.retire_trace.ctx, dut.retire_trace.pc,
                 dut.retire_trace.insn, dut.retire_trace.rd, dut.retire_trace.rd_value);
      end
      if (dut.ctl_to_sched.leave_valid) $display("%0d: leave ctx %0d kind %0d", cycle, dut.ctl_to_sched.leave_ctx, dut.ctl_to_sched.leave_kind);
      if (dut.ctl_to_sched.run_valid) $display("%0d: run ctx %0d", cycle, dut.ctl_to_sched.run_ctx);
      if (|dut.sched_to_ctl.restart) $display("%0d: restart %b", cycle, dut.sched_to_ctl.restart);
      if (|dut.sched_to_ctl.park) $display("%0d: park %b", cycle, dut.sched_to_ctl.park);
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.retire_trace.valid) begin
      retired[dut.retire_trace.ctx]++;
      if (dut.retire_trace.mem_we && dut.retire_trace.mem_addr >= A_MBOX &&
          dut.retire_trace.mem_addr < A_MBOX + 20'(4 * MBOX_WORDS) &&
          dut.retire_trace.mem_strobe == 4'hF) begin
        mbox[8'((dut.retire_trace.mem_addr-A_MBOX)>>2)] = dut.retire_trace.mem_wdata;
      end
    end
  end

  task automatic wait_mbox(int index, logic [31:0] value);
    while (mbox[index] !== value) @(posedge clk);
  endtask

  // ===========================================================================
  // Samples: one queue per port, one sample per cycle while it holds data
  // ===========================================================================

  logic [23:0] sample_queue[NUM_SPORT][$];
  int          sample_gap = 0;
  int          gap_count = 0;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_SPORT; p++) begin
      sample_valid[p] <= 1'b0;
      if (sample_queue[p].size() != 0 && gap_count == 0) begin
        logic [23:0] s;
        s = sample_queue[p].pop_front();
        sample_valid[p] <= 1'b1;
        sample_i[p]     <= s[11:0];
        sample_q[p]     <= s[23:12];
      end
    end
    if (stream_on && gap_count == 0) begin
      sample_valid[stream_port] <= 1'b1;
      sample_i[stream_port]     <= stream_sample(stream_index)[11:0];
      sample_q[stream_port]     <= stream_sample(stream_index)[23:12];
      stream_index <= stream_index + 1;
    end
    gap_count <= (gap_count == 0) ? sample_gap : gap_count - 1;
  end

  // Continuous stream on one port: sample k carries k in I and 5k in Q
  bit          stream_on = 1'b0;
  int          stream_port = 0;
  int unsigned stream_index = 0;

  function automatic logic [23:0] stream_sample(int unsigned k);
    return {12'(k * 5), 12'(k)};
  endfunction

  function automatic logic [31:0] stream_word(int unsigned k);
    logic [23:0] s = stream_sample(k);
    return {s[23:12], 4'h0, s[11:0], 4'h0};
  endfunction

  task automatic wait_samples_sent();
    for (int p = 0; p < NUM_SPORT; p++) begin
      while (sample_queue[p].size() != 0) @(posedge clk);
    end
    @(posedge clk);
  endtask

  // ===========================================================================
  // Capture channel helpers
  // ===========================================================================

  task automatic cap_state(int chan, output int state);
    logic [31:0] stat;
    apb_read(cap_reg(chan, CAP_STAT), stat);
    state = int'(stat[2:0]);
  endtask

  task automatic cap_wait_state(int chan, int state);
    int now;
    do cap_state(chan, now); while (now != state);
  endtask

  // Channel c captures port p into ring bank b for group g
  task automatic cap_setup(int chan, int port, int bank, int group, int pre, int wmark);
    apb_write(cap_reg(chan, CAP_CFG), 32'((group << 8) | (1 << port)));
    apb_write(cap_reg(chan, CAP_BANKS), 32'(bank << (4 * port)));
    apb_write(cap_reg(chan, CAP_PRE), 32'(pre));
    apb_write(cap_reg(chan, CAP_WMARK), 32'(wmark));
    apb_write(cap_reg(chan, CAP_CTRL), 32'h1);
    cap_wait_state(chan, 2);
  endtask

  // ===========================================================================
  // Jobs, completions, kills and stream beats seen at the units
  // ===========================================================================

  int unsigned jobs_taken[NUM_GROUP];
  int unsigned cpl_count[NUM_CTX];
  cpl_t        cpl_log[$];
  int unsigned beats_rd[NUM_PORT];
  int unsigned beats_wr[NUM_PORT];
  bit          kill_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < NUM_UNIT; u++) begin
        if (dut.job_valid[u] && dut.job_ready[u]) jobs_taken[dut.job.group]++;
      end
      if (dut.cpl_trace.valid) begin
        cpl_count[dut.cpl_trace.rec.ctx]++;
        cpl_log.push_back(dut.cpl_trace.rec);
      end
      for (int p = 0; p < NUM_PORT; p++) begin
        if (dut.strm_rsp[p].rd_valid && dut.strm_req[p].rd_ready) beats_rd[p]++;
        if (dut.strm_req[p].wr_valid && dut.strm_rsp[p].wr_ready) beats_wr[p]++;
      end
      if (dut.kill.valid) kill_seen = 1'b1;
    end
  end

  // ===========================================================================
  // Invariants checked in every test
  // ===========================================================================

  logic [EPOCH_W-1:0] last_epoch[NUM_GROUP];
  bit                 stale_valid[NUM_GROUP];
  logic [EPOCH_W-1:0] stale_epoch[NUM_GROUP];
  bit                 restarted[NUM_CTX];
  logic [XLEN-1:0]    restart_pc[NUM_CTX];
  bit                 kill_was;
  int unsigned        trace_restart_cycle;
  int                 restart_count[NUM_CTX];

  always @(posedge clk) begin
    if (rst_n) begin
      // A context is started only when READY, not parked, not the one leaving
      if (dut.ctl_to_sched.run_valid) begin
        automatic int next = int'(dut.ctl_to_sched.run_ctx);
        if (!dut.sched_to_ctl.ready[next] || dut.sched_to_ctl.park[next]) begin
          fail($sformatf("context %0d started while not READY or parked", next));
        end
        if (dut.ctl_to_sched.leave_valid && dut.ctl_to_sched.leave_ctx == dut.ctl_to_sched.run_ctx) begin
          fail($sformatf("context %0d resumed by its own leave", next));
        end
      end

      // No job of a group enters a unit during its kill or with an old epoch
      for (int u = 0; u < NUM_UNIT; u++) begin
        if (dut.job_valid[u] && dut.job_ready[u]) begin
          if (dut.kill.valid && dut.kill.groups[dut.job.group]) begin
            fail($sformatf("job of group %0d taken during its kill", dut.job.group));
          end
          if (stale_valid[dut.job.group] && dut.job.epoch == stale_epoch[dut.job.group]) begin
            fail($sformatf("job of group %0d with the epoch before its abort", dut.job.group));
          end
          last_epoch[dut.job.group] = dut.job.epoch;
        end
      end
      if (dut.cpl_trace.valid && stale_valid[dut.cpl_trace.rec.group] &&
          dut.cpl_trace.rec.epoch == stale_epoch[dut.cpl_trace.rec.group]) begin
        fail($sformatf("completion of group %0d with the epoch before its abort", dut.cpl_trace.rec.group));
      end
      // The abort trace marks the first cycle of the kill and the restart
      if (dut.abort_trace.first_valid !== (dut.kill.valid && !kill_was) ||
          (dut.abort_trace.first_valid && dut.kill.groups !== dut.abort_trace.first_groups)) begin
        fail("abort_trace.first_valid does not mark the first kill cycle with its groups");
      end
      if (dut.abort_trace.restart_valid) begin
        if (!dut.kill.valid || dut.kill.groups !== dut.abort_trace.restart_groups) fail("abort_trace.restart_valid outside the kill of its groups");
        trace_restart_cycle = cycle;
      end
      if (kill_was && |dut.sched_to_ctl.restart && cycle - trace_restart_cycle > 1) begin
        fail("contexts restarted more than one cycle after abort_trace.restart_valid");
      end
      if (trace_on && dut.abort_trace.restart_valid) $display("%0d: abort_trace restart groups %08h", cycle, dut.abort_trace.restart_groups);
      if (trace_on && dut.abort_trace.first_valid) $display("%0d: abort_trace first groups %08h", cycle, dut.abort_trace.first_groups);
      if (trace_on && dut.kill.valid != kill_was) $display("%0d: kill %0d", cycle, dut.kill.valid);
      if (dut.kill.valid && !kill_was) begin
        for (int g = 0; g < NUM_GROUP; g++) begin
          if (dut.kill.groups[g]) begin
            stale_valid[g] = 1'b1;
            stale_epoch[g] = last_epoch[g];
          end
        end
      end
      kill_was = dut.kill.valid;

      // AXI traffic only in the DMA tests, which the subordinate model checks
      if (test.substr(0, 2) != "dma" && (awvalid || wvalid || arvalid)) fail("AXI traffic outside a DMA test");

      // A connected bank belongs to a task group
      if (!dut.kill.valid) begin
        for (int p = 0; p < NUM_PORT; p++) begin
          if (dut.u_mem.port_conn[p] && dut.bank_stat[dut.u_mem.port_bank[p]].owner.kind !== OWN_GROUP) begin
            fail($sformatf("port %0d connected to bank %0d owned by %s", p, dut.u_mem.port_bank[p],
                           owner_text(dut.bank_stat[dut.u_mem.port_bank[p]].owner)));
          end
        end
      end

      // After a restart the context's first record is at its restart PC
      if (dut.retire_trace.valid && restarted[dut.retire_trace.ctx]) begin
        restarted[dut.retire_trace.ctx] = 1'b0;
        if (dut.retire_trace.pc !== restart_pc[dut.retire_trace.ctx]) begin
          fail($sformatf("context %0d first retired %h after restart, expected %h", dut.retire_trace.ctx,
                         dut.retire_trace.pc, restart_pc[dut.retire_trace.ctx]));
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (dut.sched_to_ctl.restart[c]) begin
          restarted[c]  = 1'b1;
          restart_pc[c] = dut.sched_to_ctl.restart_pc[c];
          restart_count[c]++;
        end
      end
    end
  end

  // ===========================================================================
  // Abort release time: request to the last bank, unit slot and context of
  // each group released
  // ===========================================================================

  int unsigned abort_req_cycle[NUM_GROUP];
  bit          abort_open     [NUM_GROUP];
  int unsigned abort_banks_cycle[NUM_GROUP];
  int unsigned abort_unit_cycle [NUM_GROUP];
  int unsigned abort_ctx_cycle  [NUM_GROUP];
  bit          abort_banks_done [NUM_GROUP];
  bit          abort_unit_done  [NUM_GROUP];
  bit          abort_ctx_done   [NUM_GROUP];
  int          release_max = 0;
  int          release_count = 0;
  int          release_time_of[NUM_GROUP];

  function automatic bit group_holds_bank(int group);
    owner_t owner = '{kind: OWN_GROUP, id: GROUP_W'(group)};
    for (int b = 0; b < NUM_BANK; b++) begin
      if (dut.bank_stat[b].owner == owner || dut.bank_stat[b].owner_final == owner) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A group holds the unit slot while a job of it is queued or running there
  function automatic bit group_in_unit(int group);
    if (dut.u_cmac0.u_queue.valid_r[0] && dut.u_cmac0.u_queue.job_r[0].group == GROUP_W'(group)) return 1'b1;
    if (dut.u_cmac0.u_queue.valid_r[1] && dut.u_cmac0.u_queue.job_r[1].group == GROUP_W'(group)) return 1'b1;
    // states 1 to 3 are PASS, DRAIN and END
    if (int'(dut.u_cmac0.u_ctl.state_r) inside {[1:3]} && dut.u_cmac0.u_ctl.job_r.group == GROUP_W'(group))
      return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < NUM_GROUP; g++) begin
        if (dut.u_sched.accepted[g]) abort_req_cycle[g] = cycle;
        if (dut.kill.valid && dut.kill.groups[g] && !abort_open[g]) begin
          abort_open[g]       = 1'b1;
          abort_banks_done[g] = 1'b0;
          abort_unit_done[g]  = 1'b0;
          abort_ctx_done[g]   = 1'b0;
        end
        if (abort_open[g]) begin
          if (!abort_banks_done[g] && !group_holds_bank(g)) begin
            abort_banks_done[g]  = 1'b1;
            abort_banks_cycle[g] = cycle;
          end
          if (!abort_unit_done[g] && !group_in_unit(g) && &dut.kill_ack[NUM_UNIT-1:0]) begin
            abort_unit_done[g]  = 1'b1;
            abort_unit_cycle[g] = cycle;
          end
          if (!abort_ctx_done[g] && dut.abort_trace.restart_valid && dut.abort_trace.restart_groups[g]) begin
            abort_ctx_done[g]  = 1'b1;
            abort_ctx_cycle[g] = cycle + 1;
          end
          if (abort_banks_done[g] && abort_unit_done[g] && abort_ctx_done[g] && !dut.kill.valid) begin
            automatic int unsigned last = abort_banks_cycle[g];
            automatic int release_time;
            if (abort_unit_cycle[g] > last) last = abort_unit_cycle[g];
            if (abort_ctx_cycle[g] > last) last = abort_ctx_cycle[g];
            release_time = int'(last - abort_req_cycle[g]);
            release_time_of[g] = release_time;
            $display("abort of group %0d: banks %0d, unit slot %0d, contexts %0d cycles after the request", g,
                     abort_banks_cycle[g] - abort_req_cycle[g], abort_unit_cycle[g] - abort_req_cycle[g],
                     abort_ctx_cycle[g] - abort_req_cycle[g]);
            if (release_time > 64) fail($sformatf("abort of group %0d released after %0d cycles", g, release_time));
            if (release_time > release_max) release_max = release_time;
            release_count++;
            abort_open[g] = 1'b0;
          end else if (!dut.kill.valid && abort_ctx_done[g]) begin
            fail($sformatf("abort of group %0d ended with banks %0d unit %0d contexts %0d released", g,
                           abort_banks_done[g], abort_unit_done[g], abort_ctx_done[g]));
            abort_open[g] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Descriptor and parameter words
  // ===========================================================================

  function automatic logic [31:0] desc_w0(int base, int step, int count);
    return 32'(base & 'h3FF) | (32'(step & 'h7FF) << 10) | (32'(count & 'h7FF) << 21);
  endfunction

  function automatic logic [31:0] desc_w1(int bank, int mode, int dir, int lo = 0, int hi = 1023);
    return 32'(lo & 'h3FF) | (32'(hi & 'h3FF) << 10) | (32'(bank) << 20) | (32'(mode) << 24) |
        (32'(dir) << 27);
  endfunction

  function automatic int log4(int n);
    case (n)
      16:      return 2;
      64:      return 3;
      256:     return 4;
      default: return 5;
    endcase
  endfunction

  // ===========================================================================
  // Test: job tables on both MAC clusters and the ALU cluster
  // ===========================================================================

  // Completions offered for one context by two units in the same cycle, and
  // the unit order in which their records reach the result slots
  int          same_cycle = 0;
  logic [NUM_UNIT-1:0] cpl_offered;
  int          same_order[$];
  int          macs_busy = 0;
  int          all_busy = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_offered <= '0;
    end else begin
      if (dut.cpl_trace.valid && same_order.size() != 0
          && int'(dut.cpl_trace.rec.ctx) == same_order[0]) begin
        if (32'(dut.cpl_trace.rec.unit) !== same_order[1]) begin
          fail($sformatf("same-cycle completions written with unit %0d before unit %0d",
                         dut.cpl_trace.rec.unit, same_order[1]));
        end
        void'(same_order.pop_front());
        void'(same_order.pop_front());
      end
      for (int u = 0; u < NUM_UNIT; u++) begin
        for (int v = u + 1; v < NUM_UNIT; v++) begin
          if (dut.unit_cpl_valid[u] && !cpl_offered[u] && dut.unit_cpl_valid[v] && !cpl_offered[v]
              && dut.unit_cpl[u].ctx == dut.unit_cpl[v].ctx) begin
            same_cycle++;
            same_order.push_back(int'(dut.unit_cpl[u].ctx));
            same_order.push_back(u);
            same_order.push_back(int'(dut.unit_cpl[u].ctx));
            same_order.push_back(v);
            $display("%0d: units %0d and %0d complete for context %0d in one cycle", cycle, u, v,
                     dut.unit_cpl[u].ctx);
          end
        end
      end
      cpl_offered <= dut.unit_cpl_valid;
      if (!dut.unit_idle[UNIT_CMAC0] && !dut.unit_idle[UNIT_CMAC1]) macs_busy++;
      if (!dut.unit_idle[UNIT_CMAC0] && !dut.unit_idle[UNIT_CMAC1] && !dut.unit_idle[UNIT_CALU]) all_busy++;
    end
  end

  task automatic test_jobs();
    string       cases_path;
    string       results_path;
    string       kind;
    int          cases_fd;
    int          results_fd;
    int          a;
    int          b;
    int          c;
    int          contexts[$];
    logic [31:0] word;

    void'($value$plusargs("cases=%s", cases_path));
    void'($value$plusargs("results=%s", results_path));
    cases_fd   = $fopen(cases_path, "r");
    results_fd = $fopen(results_path, "w");
    if (cases_fd == 0 || results_fd == 0) begin
      fail("cannot open the case or result file");
      return;
    end
    while ($fscanf(cases_fd, "%s", kind) == 1) begin
      case (kind)
        "ctx": begin
          void'($fscanf(cases_fd, "%d %d %h", a, b, c));
          grp_setup(b, 32'h0, 1, 1);
          ctx_setup(a, b, 16'(1 << EV_SW));
          contexts.push_back(a);
        end
        "dtcm": begin
          void'($fscanf(cases_fd, "%h %h", a, word));
          apb_write(20'(a), word);
        end
        "bank": begin
          void'($fscanf(cases_fd, "%d %d %h", a, b, word));
          bank_write(a, b, word);
        end
        "read": void'($fscanf(cases_fd, "%d %d %d", a, b, c));
        "slot": void'($fscanf(cases_fd, "%h", a));
        "need": void'($fscanf(cases_fd, "%d", a));
        default: fail($sformatf("unknown case line %s", kind));
      endcase
    end
    $display("jobs: tables and banks loaded at cycle %0d", cycle);
    foreach (contexts[i]) ctx_start(contexts[i]);
    foreach (contexts[i]) wait_mbox(48 + contexts[i], 32'd1);
    $display("jobs: every context done at cycle %0d", cycle);
    wait_cycles(20);

    // Slot records of every entry and the written bank ranges
    void'($rewind(cases_fd));
    while ($fscanf(cases_fd, "%s", kind) == 1) begin
      if (kind == "slot") begin
        void'($fscanf(cases_fd, "%h", a));
        for (int k = 0; k < 3; k++) begin
          apb_read(20'(a + 4 * k), word);
          $fdisplay(results_fd, "dtcm %h %h", 20'(a + 4 * k), word);
        end
      end else if (kind == "read") begin
        void'($fscanf(cases_fd, "%d %d %d", a, b, c));
        for (int w = b; w < b + c; w++) begin
          bank_read(a, w, word);
          $fdisplay(results_fd, "bank %0d %0d %h", a, w, word);
        end
      end else begin
        void'($fgets(kind, cases_fd));
      end
    end
    $fdisplay(results_fd, "same %0d", same_cycle);
    $display("jobs: %0d same-cycle completion pairs for one context", same_cycle);
    $display("jobs: %0d cycles with both MAC clusters busy, %0d with all three clusters busy",
             macs_busy, all_busy);
    if (test == "jobs" && (macs_busy == 0 || all_busy == 0)) fail("the clusters never ran at the same time");
    $fclose(cases_fd);
    $fclose(results_fd);
  endtask

  // ===========================================================================
  // Test: FFT of captured blocks (DR-04, DR-05)
  // ===========================================================================

  localparam int FFT_CTX    = 0;
  localparam int FFT_GROUP  = 1;
  localparam int RING_BANK  = 2;
  localparam int WORK_BANK  = 3;
  localparam int LOAD_BANK  = 4;
  localparam int LOAD_WORK  = 5;

  task automatic test_fft();
    string       cases_path;
    string       results_path;
    int          cases_fd;
    int          results_fd;
    int          rounds;
    int          jobs;
    int          size;
    int          inverse;
    int          source;
    int          size0;
    int          state;
    logic [11:0] re;
    logic [11:0] im;
    logic [31:0] word;
    logic [23:0] block[$];
    int          sizes[2];
    int          rd_before[NUM_PORT];
    int          wr_before[NUM_PORT];
    int          extra;
    int          gap;

    if (!$value$plusargs("cases=%s", cases_path)) fail("no +cases file");
    if (!$value$plusargs("results=%s", results_path)) fail("no +results file");
    cases_fd   = $fopen(cases_path, "r");
    results_fd = $fopen(results_path, "w");
    if (cases_fd == 0 || results_fd == 0) begin
      fail("cannot open the case or result file");
      return;
    end

    grp_setup(FFT_GROUP, 32'h0100_0000, 1, 1);
    ctx_setup(FFT_CTX, FFT_GROUP);
    cfg_write(0, 3);
    cfg_write(1, WORK_BANK);
    cfg_write(2, LOAD_BANK);
    cfg_write(3, LOAD_WORK);
    cfg_write('h44 / 4, RING_BANK);
    void'($fscanf(cases_fd, "%d", rounds));

    for (int r = 0; r < rounds; r++) begin
      void'($fscanf(cases_fd, "%d %d %d", jobs, extra, gap));
      block.delete();
      cfg_write('h40 / 4, 32'(jobs));
      for (int j = 0; j < jobs; j++) begin
        int bank_a = (j == 0) ? RING_BANK : LOAD_BANK;
        int bank_b = (j == 0) ? WORK_BANK : LOAD_WORK;
        int base = ('h48 + j * 'h14) / 4;
        void'($fscanf(cases_fd, "%d %d %d", size, inverse, source));
        sizes[j] = size;
        cfg_write(base, 32'((log4(size) - 2) | (inverse << 2) | (1 << 3)));
        cfg_write(base + 1, desc_w0(0, 0, size));
        cfg_write(base + 2, desc_w1(bank_a, int'(AM_LINEAR), 0));
        cfg_write(base + 3, desc_w0(0, log4(size), size));
        cfg_write(base + 4, desc_w1(bank_b, int'(AM_FFT), 1));
        for (int k = 0; k < size; k++) begin
          void'($fscanf(cases_fd, "%h %h", re, im));
          if (j == 0) block.push_back({im, re});
          else bank_write(LOAD_BANK, k, {im, 4'h0, re, 4'h0});
        end
      end
      size0 = sizes[0];

      // Capture the block of job 0 after a software trigger at write index 0
      if (r == 0) begin
        cap_setup(0, 0, RING_BANK, FFT_GROUP, 0, size0);
        ctx_start(FFT_CTX);
      end else begin
        apb_write(cap_reg(0, CAP_WMARK), 32'(size0));
        apb_write(cap_reg(0, CAP_CTRL), 32'h1);
        cap_wait_state(0, 2);
      end
      apb_write(cap_reg(0, CAP_TRIG), 32'h1);
      do cap_state(0, state); while (state != 3 && state != 4);
      for (int p = 0; p < NUM_PORT; p++) begin
        rd_before[p] = beats_rd[p];
        wr_before[p] = beats_wr[p];
      end
      sample_gap = gap;
      foreach (block[k]) sample_queue[0].push_back(block[k]);
      for (int k = 0; k < extra; k++) sample_queue[0].push_back(24'($urandom));
      if (extra == 0) wait_samples_sent();

      wait_mbox(MBOX_ROUND, 32'(r + 1));
      wait_samples_sent();
      if (extra != 0) $display("round %0d: %0d samples captured into the ring during the FFT, gap %0d", r, extra, gap);

      // Port A alternates read and write with B across the stages
      begin
        int a_rd = 0, a_wr = 0, b_rd = 0, b_wr = 0;
        for (int j = 0; j < jobs; j++) begin
          int stages = log4(sizes[j]);
          int quarter = sizes[j] / 4;
          a_rd += quarter * (1 + (stages + 1) / 2);
          a_wr += quarter * (stages / 2);
          b_rd += quarter * (stages / 2);
          b_wr += quarter * ((stages + 1) / 2);
        end
        if (beats_rd[PORT_CMAC0_A] - rd_before[PORT_CMAC0_A] != a_rd ||
            beats_wr[PORT_CMAC0_A] - wr_before[PORT_CMAC0_A] != a_wr ||
            beats_rd[PORT_CMAC0_B] - rd_before[PORT_CMAC0_B] != b_rd ||
            beats_wr[PORT_CMAC0_B] - wr_before[PORT_CMAC0_B] != b_wr) begin
          fail($sformatf("round %0d: port beats A %0d/%0d B %0d/%0d (read/write), expected %0d/%0d %0d/%0d",
                         r, beats_rd[PORT_CMAC0_A] - rd_before[PORT_CMAC0_A],
                         beats_wr[PORT_CMAC0_A] - wr_before[PORT_CMAC0_A],
                         beats_rd[PORT_CMAC0_B] - rd_before[PORT_CMAC0_B],
                         beats_wr[PORT_CMAC0_B] - wr_before[PORT_CMAC0_B], a_rd, a_wr, b_rd, b_wr));
        end else begin
          $display("round %0d: port A %0d read and %0d write beats, port B %0d and %0d", r, a_rd,
                   a_wr, b_rd, b_wr);
        end
      end

      // Result words and the output bank, checked by the NumPy model
      for (int j = 0; j < jobs; j++) begin
        int out_bank;
        if (log4(sizes[j]) % 2 == 0) out_bank = (j == 0) ? RING_BANK : LOAD_BANK;
        else out_bank = (j == 0) ? WORK_BANK : LOAD_WORK;
        $fdisplay(results_fd, "job %0d %0d %0d %08h %08h %08h", r, j, sizes[j], mbox[4*j],
                  mbox[4*j+1], mbox[4*j+2]);
        for (int k = 0; k < sizes[j]; k++) begin
          bank_read(out_bank, k, word);
          $fdisplay(results_fd, "%08h", word);
        end
        $display("round %0d job %0d: N=%0d status %08h exponent %0d word1 %08h", r, j, sizes[j],
                 mbox[4*j], $signed(mbox[4*j+1]), mbox[4*j+2]);
      end

      // Ring back to the channel: disable, release by the task, enable again
      if (r + 1 < rounds) begin
        apb_write(cap_reg(0, CAP_CTRL), 32'h0);
        post_sw(FFT_CTX);
        wait_bank_free(RING_BANK);
      end
    end

    $fclose(cases_fd);
    $fclose(results_fd);
  endtask

  // ===========================================================================
  // Switch latency: yield in ID to the next context in EX, and to the live
  // crossbar connection when that first instruction is a job issue
  // ===========================================================================

  bit          yield_open = 1'b0;
  int unsigned yield_cycle;
  int          yield_next;
  bit          conn_open = 1'b0;
  int unsigned conn_yield_cycle;
  int          conn_bank;
  bit          conn_half;
  int          lat_issue_max[2] = '{0, 0};
  int          lat_conn_max[2] = '{0, 0};
  int          lat_issue_count[2] = '{0, 0};
  int          lat_conn_count[2] = '{0, 0};
  int          lat_conn_fast = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (conn_open && dut.u_mem.port_conn[PORT_CMAC0_A] &&
          dut.u_mem.port_bank[PORT_CMAC0_A] == BANK_W'(conn_bank)) begin
        automatic int latency = int'(cycle - conn_yield_cycle);
        conn_open = 1'b0;
        lat_conn_count[conn_half]++;
        if (latency > lat_conn_max[conn_half]) lat_conn_max[conn_half] = latency;
        if (latency > 4) fail($sformatf("yield at %0d: connection live after %0d cycles", conn_yield_cycle, latency));
      end
      // A context parked by an abort right after it was picked never reaches EX
      if (yield_open && dut.sched_to_ctl.park[yield_next]) yield_open = 1'b0;
      if (yield_open && dut.u_ctl.ex_r.valid && !dut.u_ctl.ex_r.pseudo &&
          int'(dut.u_ctl.ex_r.ctx) == yield_next) begin
        automatic int latency = int'(cycle - yield_cycle);
        automatic bit half = dut.u_ctl.ex_r.pc[1];
        yield_open = 1'b0;
        lat_issue_count[half]++;
        if (latency > lat_issue_max[half]) lat_issue_max[half] = latency;
        if (latency > 4) fail($sformatf("yield at %0d: next context in EX after %0d cycles", yield_cycle, latency));
        // The 4-cycle target holds for a job to an idle unit with ready banks,
        // which is the fast start, so queued jobs are not measured
        if (dut.job_valid[UNIT_CMAC0] && dut.job_ready[UNIT_CMAC0] && int'(dut.job.ctx) == yield_next &&
            dut.job.fast) begin
          conn_open        = 1'b1;
          conn_yield_cycle = yield_cycle;
          conn_bank        = int'(dut.job.desc[0].bank);
          conn_half        = half;
          if (dut.job.fast) lat_conn_fast++;
        end
      end
      if (dut.ctl_to_sched.leave_valid && dut.ctl_to_sched.leave_kind == LV_YIELD &&
          dut.ctl_to_sched.run_valid) begin
        yield_open  = 1'b1;
        yield_cycle = cycle;
        yield_next  = int'(dut.ctl_to_sched.run_ctx);
      end
    end
  end

  task automatic report_latency();
    $display("yield to next context in EX: max %0d cycles over %0d word-aligned resumes, %0d over %0d halfword-aligned",
             lat_issue_max[0], lat_issue_count[0], lat_issue_max[1], lat_issue_count[1]);
    $display("yield to live connection: max %0d cycles over %0d word-aligned issues, %0d over %0d halfword-aligned (%0d fast)",
             lat_conn_max[0], lat_conn_count[0], lat_conn_max[1], lat_conn_count[1], lat_conn_fast);
  endtask

  // ===========================================================================
  // Test: yield latency (DR-01, DR-02)
  // ===========================================================================

  task automatic test_latency();
    grp_setup(1, 32'h0010_0000, 0, 0);
    grp_setup(2, 32'h0010_0000, 0, 0);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    for (int k = 0; k < 16; k++) begin
      bank_write(6, k, 32'((k + 1) | ((k + 3) << 16)));
      bank_write(7, k, 32'((2 * k + 1) | ((5 - k) << 16)));
    end
    cfg_write(0, desc_w0(0, 0, 16));
    cfg_write(1, desc_w1(6, int'(AM_LINEAR), 0));
    cfg_write(2, desc_w0(0, 0, 16));
    cfg_write(3, desc_w1(7, int'(AM_LINEAR), 0));

    // Both groups armed, the task group of context 1 first
    apb_write(grp_reg(2, GRP_CMD), 32'h1);
    apb_write(grp_reg(1, GRP_CMD), 32'h1);
    ctx_start(1);
    ctx_start(0);

    wait_mbox(0, 32'd8);
    report_latency();
    if (lat_conn_count[0] != 8 || lat_conn_count[1] != 8) begin
      fail($sformatf("expected 8 measured issues at each alignment, saw %0d and %0d", lat_conn_count[0],
                     lat_conn_count[1]));
    end
    if (cpl_count[1] != 16) fail($sformatf("%0d completions for context 1, expected 16", cpl_count[1]));
  endtask

  // ===========================================================================
  // Directed-test helpers
  // ===========================================================================

  localparam logic [31:0] UNITY = 32'h0000_4000;

  function automatic logic [31:0] pattern(int bank, int word);
    return 32'(((word * 3 + bank) & 'h3FF) | (((bank * 7 - word) & 'h3FF) << 16));
  endfunction

  task automatic fill_bank(int bank, int words, bit unity = 0);
    for (int k = 0; k < words; k++) bank_write(bank, k, unity ? UNITY : pattern(bank, k));
  endtask

  task automatic check_bank(int bank, int words, int source, string what);
    logic [31:0] word;
    int          bad = 0;
    for (int k = 0; k < words; k += (words > 64 ? 29 : 1)) begin
      bank_read(bank, k, word);
      if (word !== pattern(source, k)) begin
        if (bad++ == 0) fail($sformatf("%s: bank %0d word %0d = %08h, expected %08h", what, bank, k, word, pattern(source, k)));
      end
    end
    bank_read(bank, words - 1, word);
    if (word !== pattern(source, words - 1)) fail($sformatf("%s: bank %0d last word %08h", what, bank, word));
  endtask

  // Descriptor pair n of the configuration block at CFG + 8n
  task automatic cfg_desc(int n, int bank, int dir, int count, int mode = int'(AM_LINEAR));
    cfg_write(2 * n, desc_w0(0, 0, count));
    cfg_write(2 * n + 1, desc_w1(bank, mode, dir));
  endtask

  task automatic expect_reg(logic [19:0] addr, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] word;
    apb_read(addr, word);
    if ((word & mask) !== value) fail($sformatf("%s: %05h reads %08h, expected %08h under mask %08h", what, addr, word, value, mask));
  endtask

  task automatic expect_owner(int bank, own_kind_e kind, int id, string what);
    owner_t owner = dut.bank_stat[bank].owner;
    if (owner.kind !== kind || (kind == OWN_GROUP && 32'(owner.id) !== id)) begin
      fail($sformatf("%s: bank %0d owned by %s", what, bank, owner_text(owner)));
    end
    if (dut.bank_stat[bank].owner_final !== owner || dut.bank_stat[bank].ticket_next !== dut.bank_stat[bank].ticket_serve) begin
      fail($sformatf("%s: bank %0d has operations pending", what, bank));
    end
  endtask

  // Owner changes of one bank, printed as they happen
  int     watch_bank = -1;
  owner_t watch_owner;
  string  watch_log[$];

  always @(posedge clk) begin
    if (rst_n && watch_bank >= 0 && dut.bank_stat[watch_bank].owner !== watch_owner) begin
      watch_owner = dut.bank_stat[watch_bank].owner;
      watch_log.push_back(owner_text(watch_owner));
      $display("cycle %0d: bank %0d owner %s, tickets next %0d serve %0d", cycle, watch_bank,
               owner_text(watch_owner), dut.bank_stat[watch_bank].ticket_next, dut.bank_stat[watch_bank].ticket_serve);
    end
  end

  task automatic abort_group(int group);
    apb_write(grp_reg(group, GRP_CMD), 32'h4);
  endtask

  task automatic wait_kill_end();
    while (!dut.kill.valid) @(posedge clk);
    while (dut.kill.valid) @(posedge clk);
  endtask

  task automatic expect_no_fault(int ctx, int group, string what);
    expect_reg(ctx_reg(ctx, CTX_FAULT), 32'hF, 32'h0, $sformatf("%s: fault cause of context %0d", what, ctx));
    expect_reg(grp_reg(group, GRP_ABORTS), 32'hFFFF, 32'h0, $sformatf("%s: aborts of group %0d", what, group));
  endtask

  // ===========================================================================
  // Test: every group fails in one cycle
  // ===========================================================================

  // Groups 1 to 6 hold contexts and banks, groups 9 to 20 hold only an armed
  // deadline, and all 18 deadlines are set to one cycle. Groups 7 and 8 are
  // aborted by register writes while that sequence runs. The release monitor
  // measures every group against 64 cycles.
  // The deadline write and the arm command each take a fixed number of
  // cycles, measured on the first attempt and used for the next.
  int unsigned arm_write_cycles = 0;
  int unsigned arm_cmd_cycles = 0;

  task automatic arm_at(int group, logic [31:0] target);
    for (int attempt = 0; attempt < 4; attempt++) begin
      logic [31:0] t_write;
      logic [31:0] t_cmd;
      logic [31:0] rel;
      t_write = dut.u_sched.now_r;
      rel = target - t_write - arm_write_cycles - arm_cmd_cycles;
      apb_write(grp_reg(group, GRP_DEADLINE), rel);
      t_cmd = dut.u_sched.now_r;
      apb_write(grp_reg(group, GRP_CMD), 32'h1);
      wait_cycles(3);
      if (dut.u_sched.grp_armed[group] && dut.u_sched.grp_abs[group] == target) return;
      arm_write_cycles = t_cmd - t_write;
      arm_cmd_cycles   = dut.u_sched.grp_abs[group] - rel - t_cmd;
    end
    fail($sformatf("deadline of group %0d not placed at %0d", group, target));
  endtask

  logic [NUM_GROUP-1:0] sequence_sets[$];

  always @(posedge clk) begin
    if (rst_n && dut.abort_trace.first_valid) sequence_sets.push_back(dut.abort_trace.first_groups);
  end

  task automatic test_abort_all();
    logic [31:0] target;
    int unsigned first_seen;
    logic [NUM_GROUP-1:0] first_set;
    logic [NUM_GROUP-1:0] expect_set;
    logic written;

    for (int c = 0; c < NUM_CTX; c++) begin
      grp_setup(c + 1, 32'h0, 1, 0);
      ctx_setup(c, c + 1, 16'(1 << EV_SW));
    end
    for (int c = 0; c < 4; c++) begin
      fill_bank(3 * c, 256);
      fill_bank(3 * c + 1, 256);
    end
    for (int c = 0; c < NUM_CTX; c++) ctx_start(c);
    wait_cycles(3000);
    for (int b = 0; b < NUM_BANK; b++) begin
      automatic int owner_group = b < 12 ? b / 3 + 1 : b - 7;
      if (bank_owner(b) !== owner_t'{kind: OWN_GROUP, id: GROUP_W'(owner_group)})
        fail($sformatf("bank %0d before the abort owned by %s", b, owner_text(bank_owner(b))));
    end

    target = dut.u_sched.now_r + 20000;
    written = 1'b0;
    expect_set = '0;
    for (int g = 1; g <= 6; g++) begin
      arm_at(g, target);
      expect_set[g] = 1'b1;
    end
    for (int g = 9; g <= 20; g++) begin
      arm_at(g, target);
      expect_set[g] = 1'b1;
    end

    // The register write of group 7's abort takes as long as a whole
    // sequence, so it starts one cycle after the deadline to land its
    // request inside the first sequence
    while (dut.u_sched.now_r != target + 1) @(posedge clk);
    fork
      begin
        abort_group(7);
        written = 1'b1;
      end
    join_none
    while (!dut.kill.valid) @(posedge clk);
    first_set = dut.kill.groups;
    first_seen = cycle;
    if (first_set != expect_set) fail($sformatf("first sequence took groups %08h, expected %08h", first_set, expect_set));
    while (!written) @(posedge clk);
    if (!dut.kill.valid) fail("group 7 was not requested during the first sequence");
    abort_group(8);
    wait_cycles(200);
    if (sequence_sets.size() < 2 || !sequence_sets[1][7])
      fail("group 7, requested during the first sequence, is not in the second");
    if (!(sequence_sets.size() >= 2 && sequence_sets[1][8]) && !(sequence_sets.size() >= 3 && sequence_sets[2][8]))
      fail("group 8 waited for more than one sequence");

    for (int g = 1; g <= 20; g++) begin
      expect_reg(grp_reg(g, GRP_ABORTS), 32'hFFFF, 32'd1, $sformatf("aborts of group %0d", g));
      if (release_time_of[g] == 0) fail($sformatf("no release measured for group %0d", g));
    end
    for (int b = 0; b < NUM_BANK; b++) expect_owner(b, OWN_FREE, 0, "bank after the aborts");
    for (int c = 0; c < NUM_CTX; c++) begin
      expect_reg(ctx_reg(c, CTX_FAULT), 32'hF, 32'h0, $sformatf("fault cause of context %0d", c));
      expect_reg(ctx_reg(c, CTX_JOBS), 32'hFF_FFFF, 32'h0, $sformatf("outstanding jobs of context %0d", c));
      if (restart_count[c] != 2) fail($sformatf("context %0d restarted %0d times", c, restart_count[c]));
    end
    $display("abort of 20 groups: 18 in one sequence at %0d, 2 in the next, longest release %0d cycles",
             first_seen, release_max);
  endtask

  // ===========================================================================
  // Test: refused jobs on CMAC0 followed at once by the other stream's job
  // ===========================================================================

  // Context 0 (group 1) issues a job with a bad configuration and posts
  // context 1 (group 2), which issues a 64-word VMUL at once. The VMUL must
  // take no more than 8 cycles longer than it does alone (round 0), the bad
  // job must complete within 8 cycles with status 4, and no group is aborted,
  // except by the last round, whose descriptor slot 3 is refused at issue.
  int unsigned good_issue_cycle;
  int unsigned good_cpl_cycle;
  int unsigned bad_issue_cycle;
  int unsigned bad_cpl_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.job_valid[UNIT_CMAC0] && dut.job_ready[UNIT_CMAC0]) begin
        if (dut.job.ctx == 3'd1) good_issue_cycle = cycle;
        else bad_issue_cycle = cycle;
      end
      if (dut.cpl_trace.valid && dut.cpl_trace.rec.ctx == 3'd1) good_cpl_cycle = cycle;
      if (dut.cpl_trace.valid && dut.cpl_trace.rec.ctx == 3'd0) bad_cpl_cycle = cycle;
    end
  end

  task automatic test_bad_job();
    localparam int ROUNDS = 10;
    int          kind[ROUNDS] = '{0, 1, 1, 1, 2, 2, 3, 4, 5, 6};
    string       name[ROUNDS] = '{"none (reference)", "FFT A count", "FFT B read", "FFT B base",
                                  "VMUL D count", "VMUL D read", "undefined op", "FFT without B",
                                  "DOT B short", "descriptor slot 3"};
    logic [31:0] words[ROUNDS][7];
    int          reference = 0;
    logic [31:0] data;

    // FFT descriptors: 256 points (S = 4) in round 1, 64 points (S = 3) after
    words[0] = '{0, 0, 0, 0, 0, 0, 0};
    words[1] = '{desc_w0(0, 0, 128), desc_w1(0, int'(AM_LINEAR), 0), desc_w0(0, 4, 256),
                 desc_w1(1, int'(AM_FFT), 1), 0, 0, 32'h0A};
    words[2] = '{desc_w0(0, 0, 64), desc_w1(0, int'(AM_LINEAR), 0), desc_w0(0, 3, 64),
                 desc_w1(1, int'(AM_FFT), 0), 0, 0, 32'h09};
    words[3] = '{desc_w0(0, 0, 64), desc_w1(0, int'(AM_LINEAR), 0), desc_w0(32, 3, 64),
                 desc_w1(1, int'(AM_FFT), 1), 0, 0, 32'h09};
    words[4] = '{desc_w0(0, 0, 64), desc_w1(0, int'(AM_LINEAR), 0), desc_w0(0, 0, 64),
                 desc_w1(1, int'(AM_LINEAR), 0), desc_w0(0, 0, 128), desc_w1(2, int'(AM_LINEAR), 1), 14};
    words[5] = '{desc_w0(0, 0, 64), desc_w1(0, int'(AM_LINEAR), 0), desc_w0(0, 0, 64),
                 desc_w1(1, int'(AM_LINEAR), 0), desc_w0(0, 0, 64), desc_w1(2, int'(AM_LINEAR), 0), 14};
    words[6] = '{desc_w0(0, 0, 64), desc_w1(0, int'(AM_LINEAR), 0), desc_w0(0, 0, 64),
                 desc_w1(1, int'(AM_LINEAR), 0), desc_w0(0, 0, 64), desc_w1(2, int'(AM_LINEAR), 1), 14};
    words[7] = '{desc_w0(0, 0, 64), desc_w1(0, int'(AM_LINEAR), 0), desc_w0(0, 3, 64),
                 desc_w1(1, int'(AM_FFT), 1), 0, 0, 32'h09};
    words[8] = '{desc_w0(0, 0, 64), desc_w1(0, int'(AM_LINEAR), 0), desc_w0(0, 0, 32),
                 desc_w1(1, int'(AM_LINEAR), 0), 0, 0, 14};
    words[9] = words[7];

    grp_setup(1, 32'h0, 1, 0);
    grp_setup(2, 32'h0, 1, 0);
    ctx_setup(0, 1, 16'(1 << EV_SW));
    ctx_setup(1, 2, 16'(1 << EV_SW));
    fill_bank(10, 64);
    fill_bank(11, 64, 1);
    cfg_write(8, desc_w0(0, 0, 64));
    cfg_write(9, desc_w1(10, int'(AM_LINEAR), 0));
    cfg_write(10, desc_w0(0, 0, 64));
    cfg_write(11, desc_w1(11, int'(AM_LINEAR), 0));
    cfg_write(12, desc_w0(0, 0, 64));
    cfg_write(13, desc_w1(12, int'(AM_LINEAR), 1));
    cfg_write(14, 32'd14);
    ctx_start(0);
    ctx_start(1);
    wait_cycles(100);
    post_sw(1);
    wait_mbox(2, 1);
    wait_cycles(50);

    for (int r = 0; r < ROUNDS; r++) begin
      int good_time;
      for (int k = 0; k < 7; k++) cfg_write(k, words[r][k]);
      cfg_write(7, 32'(kind[r]));
      if (r == 0) begin
        post_sw(1);
      end else begin
        post_sw(0);
      end
      if (kind[r] == 6) begin
        while (!dut.kill.valid) @(posedge clk);
        post_sw(1);
      end
      wait_mbox(2, 32'(r + 2));
      wait_cycles(20);
      good_time = int'(good_cpl_cycle - good_issue_cycle);
      if (r == 0) reference = good_time;
      $display("round %0d (%s): other stream's VMUL %0d cycles (alone %0d), issued %0d cycles after the refused job, which took %0d cycles, status word %08h",
               r, name[r], good_time, reference, int'(good_issue_cycle - bad_issue_cycle),
               (kind[r] != 0 && kind[r] != 6) ? int'(bad_cpl_cycle - bad_issue_cycle) : 0, mbox[0]);
      if (mbox[1][6:4] !== 3'd0) fail($sformatf("round %0d: other stream's job status %0d", r, mbox[1][6:4]));
      if (good_time > reference + 8) fail($sformatf("round %0d (%s): other stream's job took %0d cycles, alone %0d", r,
                                                     name[r], good_time, reference));
      if (kind[r] != 0 && kind[r] != 6) begin
        if (mbox[0][6:4] !== 3'd4 || !mbox[0][31]) fail($sformatf("round %0d (%s): status word %08h, expected refused", r,
                                                                  name[r], mbox[0]));
        if (bad_cpl_cycle - bad_issue_cycle > 8) fail($sformatf("round %0d (%s): refused job took %0d cycles", r, name[r],
                                                                 bad_cpl_cycle - bad_issue_cycle));
        expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'd0, $sformatf("round %0d: aborts of group 1", r));
      end
    end
    expect_reg(ctx_reg(0, CTX_FAULT), 32'hF, 32'(FC_ILLEGAL), "fault of the slot 3 issue");
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'd1, "aborts of group 1 after the slot 3 issue");
    expect_reg(grp_reg(2, GRP_ABORTS), 32'hFFFF, 32'd0, "aborts of group 2");
    expect_reg(ctx_reg(1, CTX_FAULT), 32'hF, 32'h0, "fault cause of context 1");
    for (int b = 0; b < 3; b++) expect_owner(b, OWN_FREE, 0, "bank of the aborted group");
    for (int k = 0; k < 64; k++) begin
      bank_read(12, k, data);
      if (data !== pattern(10, k)) begin
        fail($sformatf("VMUL output word %0d reads %08h, expected %08h", k, data, pattern(10, k)));
        break;
      end
    end
  endtask

  // ===========================================================================
  // Test: owed return after a converted give (protocol model counterexample)
  // ===========================================================================

  // Group 1 holds the ring after a trigger and gives it to group 2, which
  // gives it back behind a long VMUL, and group 1 queues two jobs on the ring
  // behind that. Group 1 is aborted while the VMUL runs, so the give back is
  // served as a release and the return of group 1's ring is still owed. A
  // trigger held meanwhile must hand the ring to the restarted group 1 once,
  // and the owed return must never take it away again.
  task automatic test_owed_return();
    int unsigned handed_at;
    owner_t      fresh_owner;

    grp_setup(1, 32'h0010_0000, 1, 1);
    grp_setup(2, 32'h0010_0000, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_DETECT0));
    ctx_setup(1, 2, 16'(1 << EV_SW));
    cfg_write('h3c / 4, 0);
    fill_bank(5, 1024, 1);
    cap_setup(0, 0, RING_BANK, 1, 16, 0);
    ctx_start(0);
    ctx_start(1);
    sample_gap = 1;
    stream_on  = 1'b1;
    wait_cycles(300);

    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    wait_mbox(3, 1);
    wait_mbox(1, 1);
    if (dut.bank_stat[RING_BANK].owner !== owner_t'{kind: OWN_GROUP, id: 5'd2})
      fail($sformatf("ring owned by %s while the VMUL runs", owner_text(dut.bank_stat[RING_BANK].owner)));
    if (dut.bank_stat[RING_BANK].owner_final !== owner_t'{kind: OWN_GROUP, id: 5'd1})
      fail("ring not given back behind the VMUL");

    abort_group(1);
    wait_kill_end();
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    if (!dut.u_mem.port_conn[PORT_CMAC0_A]) fail("the VMUL ended before the abort finished");

    // The VMUL ends, the give back is served as a release, the held trigger
    // hands the ring to the fresh packet group
    fresh_owner = '{kind: OWN_GROUP, id: 5'd1};
    handed_at = 0;
    for (int n = 0; n < 3000 && handed_at == 0; n++) begin
      @(posedge clk);
      if (dut.bank_stat[RING_BANK].owner == fresh_owner) handed_at = cycle;
    end
    if (handed_at == 0) fail("the held trigger never handed the ring to the restarted group");
    wait_mbox(2, 1);
    for (int n = 0; n < 300; n++) begin
      @(posedge clk);
      if (dut.bank_stat[RING_BANK].owner !== fresh_owner) begin
        fail($sformatf("ring taken from the fresh packet group by %s", owner_text(dut.bank_stat[RING_BANK].owner)));
        break;
      end
    end
    if (dut.bank_stat[RING_BANK].ticket_next !== dut.bank_stat[RING_BANK].ticket_serve)
      fail("ring tickets outstanding after the hand-over");
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of the packet group");
    expect_reg(grp_reg(2, GRP_ABORTS), 32'hFFFF, 32'h0, "aborts of the other group");
    stream_on = 1'b0;
    $display("ring handed to the restarted packet group at cycle %0d and kept", handed_at);
  endtask

  // ===========================================================================
  // Test DR-07: release behind a long job, claim and job of an aborted group
  // ===========================================================================

  task automatic test_dr07();
    int unsigned kill_cycle;
    grp_setup(1, 32'h0, 1, 1);
    grp_setup(2, 32'h0, 1, 1);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    fill_bank(9, 1024);
    fill_bank(10, 1024, 1);
    fill_bank(12, 16);
    fill_bank(13, 16, 1);
    cfg_desc(0, 9, 0, 1024);
    cfg_desc(1, 10, 0, 1024);
    cfg_desc(2, 11, 1, 1024);
    cfg_write(6, 14);
    cfg_desc(4, 12, 0, 16);
    cfg_desc(5, 13, 0, 16);
    cfg_desc(6, 9, 1, 16);
    watch_owner = dut.bank_stat[9].owner;
    watch_bank  = 9;

    ctx_start(0);
    ctx_start(1);
    wait_mbox(1, 1);
    abort_group(2);
    while (!dut.kill.valid) @(posedge clk);
    kill_cycle = cycle;
    if (dut.bank_stat[9].ticket_next - dut.bank_stat[9].ticket_serve !== 4) begin
      fail($sformatf("bank 9 at the kill: %0d tickets outstanding, expected job, release, claim and job of g",
                     3'(dut.bank_stat[9].ticket_next - dut.bank_stat[9].ticket_serve)));
    end
    // The serving count holds on the job of n until that job ends
    begin
      logic [TICKET_W-1:0] serve = dut.bank_stat[9].ticket_serve;
      while (cpl_count[0] == 0) begin
        @(posedge clk);
        if (dut.bank_stat[9].ticket_serve !== serve && cpl_count[0] == 0 && !dut.cpl_trace.valid) begin
          fail("bank 9 served past the running job of n");
          break;
        end
      end
    end
    wait_mbox(2, 1);
    wait_cycles(20);

    if (mbox[0][31] !== 1'b1 || mbox[0][5:4] !== 2'd0) fail($sformatf("job of n: status word %08h", mbox[0]));
    check_bank(11, 1024, 9, "output of n");
    check_bank(9, 1024, 9, "bank 9 after the abort of g");
    expect_owner(9, OWN_FREE, 0, "bank 9 at the end");
    expect_owner(12, OWN_FREE, 0, "bank 12 of g at the end");
    expect_owner(13, OWN_FREE, 0, "bank 13 of g at the end");
    foreach (watch_log[i]) if (watch_log[i] == "group 2") fail("bank 9 was handed to the aborted group");
    if (cpl_count[1] != 0) fail("completion written for the aborted context");
    expect_reg(grp_reg(2, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of g");
    expect_reg(A_IRQ, 32'h3F, 32'h1, "interrupt status after the abort (ABORT only)");
    if (restart_count[1] != 2) fail($sformatf("context of g restarted %0d times, expected START and one abort", restart_count[1]));
  endtask

  // ===========================================================================
  // Leaves per context and kind
  // ===========================================================================

  int unsigned leaves[NUM_CTX][8];

  always @(posedge clk) begin
    if (rst_n && dut.ctl_to_sched.leave_valid) leaves[dut.ctl_to_sched.leave_ctx][dut.ctl_to_sched.leave_kind]++;
  end

  // ===========================================================================
  // Test: bank given under a running job, giver aborted
  // ===========================================================================

  task automatic test_give_abort();
    grp_setup(1, 32'h0, 1, 1);
    grp_setup(2, 32'h0, 1, 1);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    fill_bank(5, 1024);
    fill_bank(6, 1024, 1);
    fill_bank(8, 16);
    fill_bank(14, 16, 1);
    cfg_desc(0, 5, 0, 1024);
    cfg_desc(1, 6, 0, 1024);
    cfg_desc(2, 7, 1, 1024);
    cfg_write(6, 14);
    cfg_desc(4, 8, 0, 16);
    cfg_desc(5, 14, 0, 16);
    cfg_desc(6, 5, 1, 16);
    watch_owner = dut.bank_stat[5].owner;
    watch_bank  = 5;

    ctx_start(1);
    wait_cycles(100);
    ctx_start(0);
    wait_mbox(1, 1);
    abort_group(1);
    while (!dut.kill.valid) @(posedge clk);
    if (!(dut.u_mem.port_conn[PORT_CMAC0_A] && dut.u_mem.port_bank[PORT_CMAC0_A] == 4'd5)) begin
      fail("J1 was not running on bank 5 when g was aborted");
    end

    // J2 must find bank 5 owned by h when it connects
    fork
      begin : owner_at_connect
        while (!(dut.u_mem.port_conn[PORT_CMAC0_D] && dut.u_mem.port_bank[PORT_CMAC0_D] == 4'd5)) @(posedge clk);
        if (dut.bank_stat[5].owner !== owner_t'{kind: OWN_GROUP, id: 5'd2}) begin
          fail($sformatf("J2 connected to bank 5 owned by %s", owner_text(dut.bank_stat[5].owner)));
        end
      end
    join_none
    wait_mbox(6, 1);
    wait_cycles(20);
    disable fork;

    if (!mbox[2][EV_BANK]) fail($sformatf("h woke from its bank wait with events %04h", mbox[2]));
    if (mbox[3][31] !== 1'b1 || mbox[3][5:4] !== 2'd0) fail($sformatf("J2 status word %08h", mbox[3]));
    if (mbox[4] !== pattern(8, 3) || mbox[5] !== pattern(8, 15)) begin
      fail($sformatf("h read %08h %08h from bank 5, expected %08h %08h", mbox[4], mbox[5], pattern(8, 3), pattern(8, 15)));
    end
    check_bank(5, 16, 8, "output of J2");
    expect_no_fault(1, 2, "h");
    expect_owner(5, OWN_GROUP, 2, "bank 5 at the end");
    expect_owner(6, OWN_FREE, 0, "bank 6 of g at the end");
    expect_owner(7, OWN_FREE, 0, "bank 7 of g at the end");
    if (cpl_count[0] != 0) fail("completion written for the aborted J1");
  endtask

  // ===========================================================================
  // Test DR-06: give, post and an immediate scalar load of the receiver
  // ===========================================================================

  task automatic test_handover_load();
    grp_setup(1, 32'h0, 1, 1);
    grp_setup(2, 32'h0, 1, 1);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    fill_bank(8, 1024);
    fill_bank(9, 1024, 1);
    fill_bank(10, 1024);
    cfg_desc(0, 8, 0, 1024);
    cfg_desc(1, 9, 0, 1024);
    cfg_desc(2, 10, 1, 1024);
    cfg_write(6, 14);
    watch_owner = dut.bank_stat[10].owner;
    watch_bank  = 10;

    ctx_start(1);
    ctx_start(0);
    wait_mbox(3, 1);
    wait_cycles(20);

    if (mbox[0][31] !== 1'b1 || mbox[0][5:4] !== 2'd0) fail($sformatf("job of g: status word %08h", mbox[0]));
    if (mbox[1] !== pattern(8, 1000) || mbox[2] !== pattern(8, 5)) begin
      fail($sformatf("h read %08h %08h from bank 10, expected %08h %08h", mbox[1], mbox[2], pattern(8, 1000), pattern(8, 5)));
    end
    if (leaves[1][LV_RETRY] == 0) fail("the load of h never waited for the hand-over");
    $display("h left %0d times to retry its load", leaves[1][LV_RETRY]);
    expect_no_fault(1, 2, "h");
    expect_owner(10, OWN_GROUP, 2, "bank 10 at the end");
  endtask

  // ===========================================================================
  // Test DR-08: abort while the group issues a job in every cycle it can
  // ===========================================================================

  bit issue_in_ex;
  bit kill_was_issue;
  int issue_hits = 0;

  always @(posedge clk) begin
    if (rst_n && dut.kill.valid && !kill_was_issue) begin
      issue_in_ex = dut.u_ctl.ex_r.valid && dut.u_ctl.ex_r.ctx == 3'd0 && dut.u_ctl.ex_r.dec.kind == ak_ctl_pkg::K_ISSUE;
    end
    kill_was_issue = dut.kill.valid;
  end

  task automatic test_abort_issue();
    int          delay;
    logic [31:0] expect_sum;
    int          sum_i = 0;
    int          sum_q = 0;

    delay = $urandom_range(0, 12);
    grp_setup(1, 32'h0, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_SW));
    fill_bank(1, 16);
    fill_bank(2, 16, 1);
    for (int k = 0; k < 16; k++) begin
      sum_i += int'(pattern(1, k) & 'h3FF);
      sum_q += int'((pattern(1, k) >> 16) & 'h3FF);
    end
    expect_sum = {16'(sum_q), 16'(sum_i)};
    cfg_desc(0, 1, 0, 16);
    cfg_desc(1, 2, 0, 16);
    cfg_write(6, 14);
    cfg_write('h3c / 4, 0);

    ctx_start(0);
    for (int run = 0; run < 12; run++) begin
      int unsigned taken;
      wait_mbox(1, 32'(run + 1));
      taken = jobs_taken[1];
      while (jobs_taken[1] == taken) @(posedge clk);
      wait_cycles(delay + run);
      abort_group(1);
      while (!dut.kill.valid) @(posedge clk);
      $display("run %0d: abort %0d cycles after a job was taken; in the first kill cycle EX holds %s", run,
               delay + run, issue_in_ex ? "an issue of the group" : "no issue of the group");
      if (issue_in_ex) issue_hits++;
      wait_kill_end();
      if (mbox[2] == 1) fail("the issue loop ended before the abort");

      // Nothing of the old epoch may start once the abort has ended
      repeat (100) begin
        @(posedge clk);
        if (|dut.u_mem.port_conn) fail("a job started after the abort");
      end
      expect_reg(ctx_reg(0, CTX_JOBS), 32'hFF_FFFF, 32'h0, "outstanding jobs after the restart");
      post_sw(0);
    end
    wait_mbox(5, 1);
    wait_cycles(10);

    if (mbox[3][31] !== 1'b1 || mbox[3][5:4] !== 2'd0) fail($sformatf("DOT after restart: status %08h", mbox[3]));
    if (mbox[4] !== expect_sum) fail($sformatf("DOT after restart: %08h, expected %08h", mbox[4], expect_sum));
    expect_reg(ctx_reg(0, CTX_JOBS), 32'hFF_FFFF, 32'h0, "outstanding jobs at the end");
    $display("jobs taken: %0d, completions written: %0d, aborts meeting an issue in EX: %0d", jobs_taken[1],
             cpl_count[0], issue_hits);
    if (issue_hits == 0) fail("no abort met an issue of the group in EX, so the case was not exercised");
  endtask

  // ===========================================================================
  // Test DR-09: false detect, real trigger held, header rejected by abort
  // ===========================================================================

  localparam int DR09_DEADLINE = 20000;

  task automatic test_false_detect();
    int unsigned real_first;
    int unsigned real_last;
    int unsigned time_at_restart;
    logic [31:0] stat;
    logic [31:0] slack;

    grp_setup(1, DR09_DEADLINE, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_DETECT0));
    cfg_write('h3c / 4, 0);
    cap_setup(0, 0, 2, 1, 16, 0);
    ctx_start(0);
    sample_gap = 1;
    stream_on  = 1'b1;
    wait_cycles(300);

    // False detect
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    wait_mbox(1, 1);
    expect_reg(grp_reg(1, GRP_STATUS), 32'h1, 32'h1, "group armed by the false detect");

    // Real trigger while the ring belongs to the group, so it is held
    real_first = stream_index;
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    real_last = stream_index;
    apb_read(cap_reg(0, CAP_STAT), stat);
    if (!stat[4]) fail($sformatf("real trigger not held, CAP_STAT %08h", stat));

    post_sw(0);
    wait_kill_end();
    time_at_restart = dut.time_now;
    wait_mbox(6, 1);
    stream_on = 1'b0;
    wait_cycles(40);

    $display("real trigger between samples %0d and %0d, received at index %0d", real_first, real_last, mbox[2]);
    if (mbox[2] < real_first || mbox[2] > real_last) fail($sformatf("packet trigger index %0d outside %0d..%0d", mbox[2], real_first, real_last));
    if (mbox[5] !== stream_word(mbox[2])) fail($sformatf("trigger sample %08h, expected %08h", mbox[5], stream_word(mbox[2])));
    if (!mbox[3][0]) fail($sformatf("group not armed when the packet was received, GRP_STATUS %08h", mbox[3]));
    if (int'(mbox[4] - DR09_DEADLINE - time_at_restart) < 0 || int'(mbox[4] - DR09_DEADLINE) > int'(dut.time_now)) begin
      fail($sformatf("deadline %0d not armed by a detect after the abort (restart at %0d)", mbox[4], time_at_restart));
    end
    $display("abort ended at time %0d, packet detect armed the deadline at %0d", time_at_restart, mbox[4] - DR09_DEADLINE);
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of the packet group");
    expect_reg(A_IRQ, 32'h3F, 32'h5, "interrupt status (ABORT and FAULT of the own-group abort)");
    expect_reg(grp_reg(1, 'h10), 32'hFFFF, 32'h0, "misses of the packet group");
    apb_read(grp_reg(1, 'h18), slack);
    if ($signed(slack) < 0 || $signed(slack) > DR09_DEADLINE) fail($sformatf("slack of the packet %0d", $signed(slack)));
    $display("packet received with %0d cycles of slack", $signed(slack));
  endtask

`include "tb_top_dma.svh"
`include "tb_top_protocol.svh"

  // ===========================================================================
  // Test DR-03: wait at a loop start and yield at a loop end
  // ===========================================================================

  int unsigned wait_retires[NUM_CTX];

  always @(posedge clk) begin
    if (rst_n && dut.retire_trace.valid && dut.retire_trace.insn[6:0] == OPC_TASK &&
        dut.retire_trace.insn[14:12] == F3_TASK && dut.retire_trace.insn[31:25] == F7_WAIT) begin
      wait_retires[dut.retire_trace.ctx]++;
      if (test == "waitloops" && dut.retire_trace.ctx == 0 && !dut.retire_trace.rd_value[EV_SW]) begin
        fail($sformatf("wait of context 0 retired with events %04h", dut.retire_trace.rd_value));
      end
    end
  end

  task automatic test_wait_loops();
    grp_setup(1, 32'h0, 0, 0);
    grp_setup(2, 32'h0, 1, 0);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    ctx_start(0);
    ctx_start(1);
    wait_mbox(3, 1);
    wait_cycles(50);
    if (mbox[0] !== 7) fail($sformatf("context 0 ran its loop %0d times, expected 7", mbox[0]));
    if (mbox[1] !== 30 || mbox[2] !== 30) fail($sformatf("context 1 ended its loop at %0d, %0d", mbox[1], mbox[2]));
    if (wait_retires[0] != 7) fail($sformatf("%0d waits of context 0 retired, expected 7", wait_retires[0]));
    $display("context 0: %0d waits retired, %0d wait leaves; context 1: %0d yields that switched",
             wait_retires[0], leaves[0][LV_WAIT], leaves[1][LV_YIELD]);
    if (leaves[1][LV_YIELD] < 7) fail("context 1 handed the controller over fewer than 7 times");
  endtask

  // ===========================================================================
  // Test DR-03: abort of a READY context just before a yield
  // ===========================================================================

  bit z_aborting = 1'b0;
  int z_picked_aborting = 0;
  int yields_without_run = 0;
  bit strict_yield;

  always @(posedge clk) begin
    if (rst_n && test == "abortyield") begin
      if (dut.ctl_to_sched.leave_valid && dut.ctl_to_sched.leave_kind == LV_YIELD && !dut.ctl_to_sched.run_valid) begin
        yields_without_run++;
        if (strict_yield) fail($sformatf("context %0d left at a yield with no other context READY", dut.ctl_to_sched.leave_ctx));
      end
      if (dut.ctl_abort.valid && dut.ctl_abort.group == 5'd3) z_aborting = 1'b1;
      if (z_aborting && dut.ctl_to_sched.run_valid && dut.ctl_to_sched.run_ctx == 3'd2) z_picked_aborting++;
      if (dut.retire_trace.valid && dut.retire_trace.ctx == 3'd2 && z_aborting) begin
        fail($sformatf("context 2 retired %h between the abort request and its restart", dut.retire_trace.pc));
      end
      if (dut.sched_to_ctl.restart[2]) z_aborting = 1'b0;
    end
  end

  task automatic test_abort_yield();
    grp_setup(3, 32'h0, 0, 7);
    grp_setup(4, 32'h0, 1, 0);
    ctx_setup(2, 3, 16'(1 << EV_SW));
    ctx_setup(4, 4);
    ctx_start(2);
    wait_cycles(40);
    ctx_start(4);
    wait_mbox(6, 1);
    wait_cycles(50);
    if (mbox[4] !== 5) fail($sformatf("context 2 started %0d times, expected 5", mbox[4]));
    expect_reg(grp_reg(3, GRP_ABORTS), 32'hFFFF, 32'd4, "aborts of group 3");
    expect_no_fault(4, 4, "context 4");
    $display("context 2: %0d starts, %0d SW passes, picked %0d times from its abort request to its park",
             mbox[4], mbox[5], z_picked_aborting);
    if (z_picked_aborting == 0) fail("no yield met the abort window, so the case was not exercised");
    $display("yields that left with no context to run: %0d", yields_without_run);
  endtask

  // ===========================================================================
  // Test: yields of the earliest-deadline task beside a background task
  // ===========================================================================

  int unsigned bg_at_rearm;
  int unsigned bg_at_done;
  int unsigned yields_at_rearm;
  int unsigned yields_at_done;

  always @(posedge clk) begin
    if (rst_n && dut.retire_trace.valid && dut.retire_trace.ctx == 3'd1 && dut.retire_trace.insn[6:0] == OPC_TASK &&
        dut.retire_trace.insn[14:12] == F3_TASK) begin
      if (dut.retire_trace.insn[31:25] == F7_REARM) begin
        bg_at_rearm     = retired[0];
        yields_at_rearm = leaves[1][LV_YIELD];
      end
      if (dut.retire_trace.insn[31:25] == F7_DONE) begin
        bg_at_done     = retired[0];
        yields_at_done = leaves[1][LV_YIELD];
      end
    end
  end

  task automatic test_edf_yield();
    logic [31:0] slack;
    grp_setup(1, 32'h0, 0, 0);
    grp_setup(2, 32'h0, 7, 0);
    ctx_setup(0, 2);
    ctx_setup(1, 1);
    ctx_start(0);
    ctx_start(1);
    wait_cycles(200);
    post_sw(1);
    wait_mbox(2, 1);
    wait_cycles(100);
    if (bg_at_done - bg_at_rearm > 2) begin
      fail($sformatf("background retired %0d instructions while the deadline task was armed", bg_at_done - bg_at_rearm));
    end
    if (yields_at_done != yields_at_rearm) fail("the deadline task handed the controller over at a yield");
    if (mbox[1] !== 50) fail($sformatf("deadline task ended at %0d passes", mbox[1]));
    if (retired[0] <= bg_at_done) fail("background did not run after the deadline task");
    expect_reg(grp_reg(1, 'h10), 32'hFFFF, 32'h0, "misses of the deadline group");
    apb_read(grp_reg(1, 'h18), slack);
    if ($signed(slack) < 0 || $signed(slack) > 3000) fail($sformatf("slack %0d", $signed(slack)));
    $display("deadline task met its deadline with %0d cycles of slack; background retired %0d meanwhile",
             $signed(slack), bg_at_done - bg_at_rearm);
  endtask

  // ===========================================================================
  // Test: adjacent jobs on one bank, and a job right after an ownership
  // operation on its bank
  // ===========================================================================

  int unsigned fast_jobs = 0;
  int unsigned slow_jobs = 0;

  task automatic test_adjacent();
    string       results_path;
    int          fd;
    logic [31:0] word;
    logic [31:0] input_words[16];

    if (!$value$plusargs("results=%s", results_path)) fail("no +results file");
    fd = $fopen(results_path, "w");
    grp_setup(1, 32'h0, 1, 1);
    ctx_setup(0, 1);
    fill_bank(1, 16);
    fill_bank(4, 16, 1);
    cfg_write(0, desc_w0(0, 0, 16));
    cfg_write(1, desc_w1(3, int'(AM_LINEAR), 0));
    cfg_write(2, desc_w0(0, 2, 16));
    cfg_write(3, desc_w1(5, int'(AM_FFT), 1));
    cfg_write(6, 32'h8);
    cfg_desc(4, 1, 0, 16);
    cfg_desc(5, 4, 0, 16);
    cfg_desc(6, 6, 1, 16);
    cfg_write(14, 14);
    ctx_start(0);

    for (int pair = 0; pair < 4; pair++) begin
      for (int k = 0; k < 16; k++) begin
        input_words[k] = {4'(k + pair), 12'($urandom), 4'(pair), 12'($urandom)};
        bank_write(3, k, input_words[k]);
      end
      fast_jobs = 0;
      slow_jobs = 0;
      post_sw(0);
      wait_mbox(8 * pair, 1);
      $fdisplay(fd, "pair %0d", pair);
      for (int k = 0; k < 16; k++) $fdisplay(fd, "%08h", input_words[k]);
      $fdisplay(fd, "res %08h %08h %08h %08h %08h %08h", mbox[8*pair+1], mbox[8*pair+2], mbox[8*pair+3],
                mbox[8*pair+4], mbox[8*pair+5], mbox[8*pair+6]);
      for (int k = 0; k < 16; k++) begin
        bank_read(3, k, word);
        $fdisplay(fd, "%08h", word);
      end
      $display("pair %0d with %0d instructions between: %0d fast and %0d queued issues", pair, pair, fast_jobs, slow_jobs);
      if (slow_jobs == 0) fail($sformatf("pair %0d: the second FFT was fast-started", pair));
    end
    post_sw(0);
    wait_mbox(70, 1);
    for (int i = 0; i < 4; i++) begin
      if (mbox[64+i] !== pattern(1, 7)) fail($sformatf("job %0d after claim(6): word 7 reads %08h, expected %08h", i, mbox[64+i], pattern(1, 7)));
    end
    $fclose(fd);
  endtask

  // A second FFT of a pair never starts over the first
  bit          adj_first_open = 1'b0;

  always @(posedge clk) begin
    if (rst_n && test == "adjacent" && dut.job_valid[UNIT_CMAC0] && dut.job_ready[UNIT_CMAC0]) begin
      if (dut.job.fast) fast_jobs++;
      else slow_jobs++;
      if (dut.job.op == 7'd1 && dut.job.fast && !dut.unit_idle[UNIT_CMAC0]) fail("FFT fast-started while CMAC0 was busy");
    end
  end

  // ===========================================================================
  // Test: bounds fault and deadline miss abort their own groups only
  // ===========================================================================

  task automatic test_bounds_miss();
    logic [31:0] word;
    cpl_t        bounds_cpl;
    bit          bounds_seen = 0;

    grp_setup(1, 32'h0, 1, 1);
    grp_setup(2, 32'h0, 1, 1);
    grp_setup(3, 32'h0, 2, 1);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    ctx_setup(2, 3);
    fill_bank(1, 256);
    fill_bank(3, 1024);
    fill_bank(4, 1024, 1);
    cfg_write(0, desc_w0(0, 0, 256));
    cfg_write(1, desc_w1(1, int'(AM_LINEAR), 0));
    cfg_write(2, desc_w0(0, 4, 256));
    cfg_write(3, desc_w1(2, int'(AM_FFT), 1, 0, 100));
    cfg_write(6, 32'hA);
    cfg_desc(4, 3, 0, 1024);
    cfg_desc(5, 4, 0, 1024);
    cfg_desc(6, 5, 1, 1024);
    cfg_write(14, 14);

    ctx_start(0);
    wait_cycles(60);
    ctx_start(1);
    ctx_start(2);
    wait_mbox(0, 32'h8000_0000);
    $display("first job of group 2 done at %0d", cycle);
    do apb_read(grp_reg(1, GRP_ABORTS), word); while (word[15:0] == 0);
    post_sw(1);
    wait_mbox(2, 1);
    wait_cycles(20);

    foreach (cpl_log[i]) begin
      if (cpl_log[i].ctx == 3'd0) begin
        bounds_seen = 1'b1;
        bounds_cpl  = cpl_log[i];
      end
    end
    if (!bounds_seen || bounds_cpl.status !== CST_BOUNDS) fail("no BOUNDS completion for the FFT of group 1");
    if (mbox[1] !== 32'h8000_0000) fail($sformatf("second job of group 2: status word %08h", mbox[1]));
    check_bank(5, 1024, 3, "first job of group 2");
    check_bank(6, 1024, 3, "second job of group 2");
    expect_reg(grp_reg(1, GRP_STATUS), 32'h7_0000, 32'h2_0000, "abort cause of group 1 (BOUNDS)");
    expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of group 1");
    expect_reg(grp_reg(3, GRP_STATUS), 32'h7_0001, 32'h1_0000, "abort cause of group 3 (MISS), disarmed");
    expect_reg(grp_reg(3, 'h10), 32'hFFFF, 32'h1, "misses of group 3");
    expect_reg(grp_reg(3, GRP_ABORTS), 32'hFFFF, 32'h1, "aborts of group 3");
    expect_reg(A_IRQ, 32'h3F, 32'h3, "interrupt status (ABORT and MISS)");
    expect_no_fault(1, 2, "group 2");
    expect_owner(1, OWN_FREE, 0, "bank 1 of group 1");
    expect_owner(2, OWN_FREE, 0, "bank 2 of group 1");
    expect_owner(5, OWN_GROUP, 2, "bank 5 of group 2");
  endtask

  // ===========================================================================
  // Test: four worker groups with aborts at random times
  // ===========================================================================

  task automatic test_workers();
    int aborts[4] = '{0, 0, 0, 0};
    int total = 0;
    bit all_done;

    for (int c = 0; c < 4; c++) begin
      grp_setup(c + 1, 32'h0, 1, c);
      ctx_setup(c, c + 1, 16'(1 << EV_SW));
      fill_bank(4 * c + 1, 32 * (c + 1), 1);
    end
    for (int c = 0; c < 4; c++) ctx_start(c);

    do begin
      int victim;
      wait_cycles($urandom_range(150, 700));
      victim = $urandom_range(0, 3);
      all_done = 1'b1;
      for (int c = 0; c < 4; c++) if (mbox[24+c] !== 32'd1) all_done = 1'b0;
      if (total < 12 && mbox[24+victim] !== 32'd1) begin
        abort_group(victim + 1);
        wait_kill_end();
        aborts[victim]++;
        total++;
        wait_cycles($urandom_range(0, 50));
        post_sw(victim);
      end
    end while (!all_done);
    wait_cycles(50);

    $display("aborts per group: %0d %0d %0d %0d", aborts[0], aborts[1], aborts[2], aborts[3]);
    for (int c = 0; c < 4; c++) begin
      if (mbox[8+c] !== 32'd8) fail($sformatf("context %0d finished %0d passes", c, mbox[8+c]));
      if (mbox[16+c] !== 32'd0) fail($sformatf("context %0d counted %0d data errors", c, mbox[16+c]));
      expect_reg(ctx_reg(c, CTX_FAULT), 32'hF, 32'h0, $sformatf("fault cause of context %0d", c));
      expect_reg(ctx_reg(c, CTX_JOBS), 32'hFF_FFFF, 32'h0, $sformatf("outstanding jobs of context %0d", c));
      expect_reg(grp_reg(c + 1, GRP_ABORTS), 32'hFFFF, 32'(aborts[c]), $sformatf("aborts of group %0d", c + 1));
    end
    for (int b = 0; b < NUM_BANK; b++) expect_owner(b, OWN_FREE, 0, "bank at the end");
  endtask

  // ===========================================================================
  // Test: capture ring read by blocks and released by index under traffic
  // ===========================================================================

  task automatic test_ring_stream();
    logic [31:0] drops;
    grp_setup(1, 32'h0100_0000, 1, 1);
    ctx_setup(0, 1);
    cap_setup(0, 0, 2, 1, 0, 64);
    ctx_start(0);
    // The task spends about 28 cycles on each sample, so the stream is slower
    sample_gap = 35;
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    stream_on = 1'b1;
    wait_mbox(2, 1);
    stream_on = 1'b0;
    wait_cycles(20);
    apb_read(cap_reg(0, 'h28), drops);
    $display("%0d samples streamed, %0d blocks of 64 checked by the task, %0d drops", stream_index, mbox[0], drops);
    if (mbox[1] !== 32'd0) fail($sformatf("the task found %0d wrong samples", mbox[1]));
    if (drops !== 32'd0) fail($sformatf("%0d samples dropped", drops));
  endtask

  // ===========================================================================
  // Test: four antennas captured together, one FFT each
  // ===========================================================================

  task automatic test_fft4();
    string       cases_path;
    string       results_path;
    int          cases_fd;
    int          results_fd;
    int          rounds;
    int          jobs;
    int          extra;
    int          gap;
    int          size;
    int          inverse;
    int          source;
    logic [11:0] re;
    logic [11:0] im;
    logic [31:0] word;
    logic [23:0] block[4][$];

    void'($value$plusargs("cases=%s", cases_path));
    void'($value$plusargs("results=%s", results_path));
    cases_fd   = $fopen(cases_path, "r");
    results_fd = $fopen(results_path, "w");
    if (cases_fd == 0 || results_fd == 0) begin
      fail("cannot open the case or result file");
      return;
    end
    void'($fscanf(cases_fd, "%d", rounds));
    void'($fscanf(cases_fd, "%d %d %d", jobs, extra, gap));
    for (int j = 0; j < 4; j++) begin
      int base = ('h48 + j * 'h14) / 4;
      void'($fscanf(cases_fd, "%d %d %d", size, inverse, source));
      cfg_write(base, 32'((log4(size) - 2) | (inverse << 2) | (1 << 3)));
      cfg_write(base + 1, desc_w0(0, 0, size));
      cfg_write(base + 2, desc_w1(j, int'(AM_LINEAR), 0));
      cfg_write(base + 3, desc_w0(0, log4(size), size));
      cfg_write(base + 4, desc_w1(8 + j, int'(AM_FFT), 1));
      for (int k = 0; k < size; k++) begin
        void'($fscanf(cases_fd, "%h %h", re, im));
        block[j].push_back({im, re});
      end
    end

    grp_setup(1, 32'h0100_0000, 1, 1);
    ctx_setup(0, 1);
    apb_write(cap_reg(0, CAP_CFG), 32'((1 << 8) | 'hF));
    apb_write(cap_reg(0, CAP_BANKS), 32'h3210);
    apb_write(cap_reg(0, CAP_PRE), 32'h0);
    apb_write(cap_reg(0, CAP_WMARK), 32'(size));
    apb_write(cap_reg(0, CAP_CTRL), 32'h1);
    cap_wait_state(0, 2);
    ctx_start(0);
    apb_write(cap_reg(0, CAP_TRIG), 32'h1);
    sample_gap = 8;
    for (int j = 0; j < 4; j++) foreach (block[j][k]) sample_queue[j].push_back(block[j][k]);
    wait_mbox(MBOX_ROUND, 1);

    for (int j = 0; j < 4; j++) begin
      $fdisplay(results_fd, "job 0 %0d %0d %08h %08h %08h", j, size, mbox[4*j], mbox[4*j+1], mbox[4*j+2]);
      for (int k = 0; k < size; k++) begin
        bank_read(j, k, word);
        $fdisplay(results_fd, "%08h", word);
      end
    end
    $display("context 0 left %0d times to retry an issue", leaves[0][LV_RETRY]);
    if (leaves[0][LV_RETRY] == 0) fail("no issue found the queue full");
    $fclose(cases_fd);
    $fclose(results_fd);
  endtask

  // ===========================================================================
  // Test: an FFT killed in mid-job, another group's FFT queued behind it
  // ===========================================================================

  task automatic fft_case_to_bank(int fd, int bank, int job_cfg, int bank_b, output int size);
    int          inverse;
    int          source;
    logic [11:0] re;
    logic [11:0] im;
    int          base = ('h48 + job_cfg * 'h14) / 4;
    void'($fscanf(fd, "%d %d %d", size, inverse, source));
    cfg_write(base, 32'((log4(size) - 2) | (inverse << 2) | (1 << 3)));
    cfg_write(base + 1, desc_w0(0, 0, size));
    cfg_write(base + 2, desc_w1(bank, int'(AM_LINEAR), 0));
    cfg_write(base + 3, desc_w0(0, log4(size), size));
    cfg_write(base + 4, desc_w1(bank_b, int'(AM_FFT), 1));
    for (int k = 0; k < size; k++) begin
      void'($fscanf(fd, "%h %h", re, im));
      bank_write(bank, k, {im, 4'h0, re, 4'h0});
    end
  endtask

  task automatic dump_fft(int fd, int round, int job, int size, int out_bank, int mbox_base);
    logic [31:0] word;
    $fdisplay(fd, "job %0d %0d %0d %08h %08h %08h", round, job, size, mbox[mbox_base], mbox[mbox_base+1],
              mbox[mbox_base+2]);
    for (int k = 0; k < size; k++) begin
      bank_read(out_bank, k, word);
      $fdisplay(fd, "%08h", word);
    end
  endtask

  task automatic test_fft_kill();
    string cases_path;
    string results_path;
    int    cases_fd;
    int    results_fd;
    int    count;
    int    size_g;
    int    size_h;
    int    delay;

    void'($value$plusargs("cases=%s", cases_path));
    void'($value$plusargs("results=%s", results_path));
    cases_fd   = $fopen(cases_path, "r");
    results_fd = $fopen(results_path, "w");
    if (cases_fd == 0 || results_fd == 0) begin
      fail("cannot open the case or result file");
      return;
    end
    grp_setup(1, 32'h0, 1, 1);
    grp_setup(2, 32'h0, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_SW));
    ctx_setup(1, 2);
    void'($fscanf(cases_fd, "%d", count));
    void'($fscanf(cases_fd, "%d %d %d", count, delay, delay));
    fft_case_to_bank(cases_fd, 1, 0, 2, size_g);
    fft_case_to_bank(cases_fd, 3, 1, 4, size_h);
    ctx_start(0);
    ctx_start(1);
    wait_cycles(50);

    // Kill g somewhere in its 1,024-point FFT, with h's FFT queued behind
    post_sw(0);
    while (!(dut.u_mem.port_conn[PORT_CMAC0_A] && dut.u_mem.port_bank[PORT_CMAC0_A] == 4'd1)) @(posedge clk);
    post_sw(1);
    delay = $urandom_range(20, 1500);
    wait_cycles(delay);
    $display("abort of g %0d cycles into its FFT", delay);
    abort_group(1);
    wait_kill_end();
    wait_mbox(14, 1);
    if (cpl_count[0] != 0) fail("completion written for the killed FFT");
    $fdisplay(results_fd, "killed 0 0");
    dump_fft(results_fd, 0, 1, size_h, 3, 4);

    // g again, on a fresh input, after its restart
    void'($fscanf(cases_fd, "%d %d %d", count, delay, delay));
    fft_case_to_bank(cases_fd, 1, 0, 2, size_g);
    post_sw(0);
    wait_mbox(13, 1);
    dump_fft(results_fd, 1, 0, size_g, 2, 0);
    $fclose(cases_fd);
    $fclose(results_fd);
  endtask

  // ===========================================================================
  // Test: divide, yield, and a divide as the next context's first instruction
  // ===========================================================================

  task automatic test_div_yield();
    grp_setup(1, 32'h0, 1, 0);
    grp_setup(2, 32'h0, 0, 0);
    ctx_setup(0, 1);
    ctx_setup(1, 2);
    ctx_start(0);
    ctx_start(1);
    wait_mbox(2, 1);
    wait_cycles(20);
    if (mbox[0] !== 32'd142857) fail($sformatf("quotient of context 0: %0d", $signed(mbox[0])));
    if (mbox[1] !== -32'sd123456) fail($sformatf("quotient of context 1: %0d", $signed(mbox[1])));
    if (mbox[2] !== 32'd1) fail("context 0 did not finish");
    if (mbox[4] !== -32'sd789) fail($sformatf("remainder of context 1: %0d", $signed(mbox[4])));
    $display("context 1 retried its divide %0d times", leaves[1][LV_RETRY]);
    if (leaves[1][LV_RETRY] == 0) fail("the first divide of context 1 never found the divider busy");
    report_latency();
  endtask

  // ===========================================================================
  // Test: bit accelerator jobs from a command file (dv/unit/bit/top_case.py)
  // ===========================================================================

  int bit_first = -1;
  int bit_last = -1;

  always @(posedge clk) begin
    if (rst_n && dut.job_valid[UNIT_BIT] && dut.job_ready[UNIT_BIT] && bit_first < 0) bit_first = cycle;
    if (rst_n && dut.cpl_trace.valid && dut.cpl_trace.rec.unit == UNIT_BIT) bit_last = cycle;
  end

  task automatic test_bit();
    string       cases_path;
    string       results_path;
    int          cases_fd;
    int          results_fd;
    string       command;
    int          a;
    int          b;
    logic [31:0] value;

    if (!$value$plusargs("cases=%s", cases_path)) fail("no +cases file");
    if (!$value$plusargs("results=%s", results_path)) fail("no +results file");
    cases_fd   = $fopen(cases_path, "r");
    results_fd = $fopen(results_path, "w");
    if (cases_fd == 0 || results_fd == 0) begin
      fail("cannot open the case or result file");
      return;
    end
    while ($fscanf(cases_fd, "%s", command) == 1) begin
      case (command)
        "bank":  begin
          void'($fscanf(cases_fd, "%d %d %h", a, b, value));
          bank_write(a, b, value);
        end
        "dtcm":  begin
          void'($fscanf(cases_fd, "%h %h", a, value));
          apb_write(20'(a), value);
        end
        "ctx":   begin
          void'($fscanf(cases_fd, "%d %d", a, b));
          grp_setup(b, 32'h0, 1, 1);
          ctx_setup(a, b, 16'(1 << EV_SW));
        end
        "post":  begin
          void'($fscanf(cases_fd, "%d", a));
          post_sw(a);
        end
        "start": begin
          void'($fscanf(cases_fd, "%d", a));
          ctx_start(a);
        end
        "wait":  begin
          void'($fscanf(cases_fd, "%d %h", a, value));
          wait_mbox(a, value);
        end
        "delay": begin
          void'($fscanf(cases_fd, "%d", a));
          wait_cycles(a);
        end
        "abort": begin
          // The restarted task runs its table again and sets its done word anew
          void'($fscanf(cases_fd, "%d %d", a, b));
          while (!(dut.u_bit.u_ctl.state_r == 3'd3 && dut.u_bit.u_ctl.job_r.group == GROUP_W'(a))) begin
            @(posedge clk);
          end
          $display("abort of group %0d at cycle %0d, in its job of op %0d on the bit accelerator",
                   a, cycle, dut.u_bit.u_ctl.job_r.op);
          abort_group(a);
          wait_kill_end();
          mbox[b] = '0;
        end
        "dump":  begin
          void'($fscanf(cases_fd, "%d %d %d", a, b, value));
          for (int w = b; w < b + int'(value); w++) begin
            logic [31:0] data;
            bank_read(a, w, data);
            $fdisplay(results_fd, "bank %0d %0d %08h", a, w, data);
          end
        end
        "mbox":  begin
          void'($fscanf(cases_fd, "%d %d", a, b));
          for (int w = a; w < a + b; w++) $fdisplay(results_fd, "mbox %0d %08h", w, mbox[w]);
        end
        "budget": begin
          void'($fscanf(cases_fd, "%d", a));
          $display("bit jobs: %0d cycles from the first issue to the last completion, limit %0d",
                   bit_last - bit_first, a);
          $fdisplay(results_fd, "span %0d", bit_last - bit_first);
          if (bit_first < 0 || bit_last < 0 || bit_last - bit_first > a) fail("bit job budget exceeded");
        end
        default: fail($sformatf("unknown command %s", command));
      endcase
    end
    $fclose(cases_fd);
    $fclose(results_fd);
  endtask

  // ===========================================================================
  // Test: abort squash point, bank stores and loads in every stage
  // ===========================================================================

  // Stages at the first kill cycle, IF to WB with MEM split into a request
  // not yet accepted and an accepted access
  localparam int SQ_IF = 0;
  localparam int SQ_ID = 1;
  localparam int SQ_EX = 2;
  localparam int SQ_MEM_REQ = 3;
  localparam int SQ_MEM_TAKEN = 4;
  localparam int SQ_WB = 5;
  localparam int SQ_STAGES = 6;

  bit           squash_on = 1'b0;
  bit           squash_open = 1'b0;
  int unsigned  squash_first;
  int unsigned  squash_owner_moved;
  logic  [31:0] squash_expect[$];
  logic  [31:0] squash_seen[$];
  int           squash_hits[2][SQ_STAGES];
  logic  [31:0] squash_word[2];
  int           squash_kind_at[int];
  int unsigned  squash_moved_min = '1;
  int unsigned  squash_final_moved;
  int unsigned  squash_moved_max = 0;

  // 1 for a bank store, 2 for a bank load, both with s0 as base
  function automatic int squash_kind(logic [31:0] insn);
    if (insn[1:0] != 2'b11 || insn[19:15] != 5'd8) return 0;
    if (insn[6:0] == 7'h23) return 1;
    if (insn[6:0] == 7'h03) return 2;
    return 0;
  endfunction

  function automatic void squash_note(int stage, logic [31:0] insn);
    int kind = squash_kind(insn);
    if (kind != 0) squash_hits[kind-1][stage]++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && squash_on) begin
      if (dut.u_ctl.id_valid_r && dut.u_ctl.id_ctx_r == 3'd0) begin
        squash_kind_at[int'(dut.u_ctl.id_pc_r)] = squash_kind(dut.u_ctl.id_insn);
      end

      // A record in the restart cycle or later is past the sequence
      if (squash_open && dut.abort_trace.restart_valid) squash_open = 1'b0;

      // Bank words as the retired stores leave them, and the loads against them
      if (dut.retire_trace.valid && dut.retire_trace.ctx == 3'd0) begin
        automatic int kind = squash_kind(dut.retire_trace.insn);
        automatic int word = int'(dut.retire_trace.mem_addr[2]);
        if (kind == 1) squash_word[word] = dut.retire_trace.mem_wdata;
        if (kind == 2 && squash_word[int'(dut.retire_trace.insn[22])] !== dut.retire_trace.rd_value) begin
          fail($sformatf("bank load at pc %05h read %08h, the last retired store wrote %08h", dut.retire_trace.pc,
                         dut.retire_trace.rd_value, squash_word[int'(dut.retire_trace.insn[22])]));
        end
        if (squash_open) squash_seen.push_back(32'(dut.retire_trace.pc));
      end

      if (squash_open && squash_owner_moved == 0 &&
          (dut.bank_stat[13].owner.kind !== OWN_GROUP || dut.bank_stat[13].owner.id !== 5'd1)) begin
        squash_owner_moved = cycle - squash_first;
      end

      if (squash_open && squash_final_moved == 0 &&
          (dut.bank_stat[13].owner_final.kind !== OWN_GROUP || dut.bank_stat[13].owner_final.id !== 5'd1)) begin
        squash_final_moved = cycle - squash_first;
      end

      // Stages of context 0 in the first kill cycle
      if (dut.abort_trace.first_valid && dut.abort_trace.first_groups[1]) begin
        squash_first = cycle;
        squash_owner_moved = 0;
        squash_final_moved = 0;
        squash_open = 1'b1;
        squash_expect.delete();
        squash_seen.delete();
        if (dut.u_ctl.fetch_en && dut.u_ctl.run_ctx_r == 3'd0 &&
            squash_kind_at.exists(int'(dut.u_ctl.u_fetch.fetch_pc)) && squash_kind_at[int'(dut.u_ctl.u_fetch.fetch_pc)] != 0) begin
          squash_hits[squash_kind_at[int'(dut.u_ctl.u_fetch.fetch_pc)]-1][SQ_IF]++;
        end
        if (dut.u_ctl.id_valid_r && dut.u_ctl.id_ctx_r == 3'd0) squash_note(SQ_ID, dut.u_ctl.id_insn);
        if (dut.u_ctl.ex_r.valid && dut.u_ctl.ex_r.ctx == 3'd0) squash_note(SQ_EX, dut.u_ctl.ex_r.insn);
        if (dut.u_ctl.wb_r.valid && dut.u_ctl.wb_r.ctx == 3'd0) begin
          squash_note(SQ_WB, dut.u_ctl.wb_r.insn);
          squash_expect.push_back(32'(dut.u_ctl.wb_r.pc));
        end
        if (dut.u_ctl.mem_r.valid && dut.u_ctl.mem_r.ctx == 3'd0) begin
          if (dut.u_ctl.mem_r.kind == ak_ctl_pkg::M_BUS && dut.u_ctl.u_mem.state_r == 2'd1) begin
            squash_note(SQ_MEM_REQ, dut.u_ctl.mem_r.insn);
          end else begin
            if (dut.u_ctl.mem_r.kind == ak_ctl_pkg::M_BUS) squash_note(SQ_MEM_TAKEN, dut.u_ctl.mem_r.insn);
            squash_expect.push_back(32'(dut.u_ctl.mem_r.pc));
          end
        end
      end
    end
  end

  task automatic test_squash();
    string       stage_name[SQ_STAGES] = '{"IF", "ID", "EX", "MEM before acceptance", "MEM accepted", "WB"};
    logic [31:0] data;
    int          runs = 40;

    grp_setup(1, 32'h0, 1, 1);
    ctx_setup(0, 1, 16'(1 << EV_SW));
    bank_write(13, 0, 32'hFFFF_0000);
    bank_write(13, 1, 32'hFFFF_0001);
    squash_word[0] = 32'hFFFF_0000;
    squash_word[1] = 32'hFFFF_0001;
    cfg_write('h3c / 4, 0);
    squash_on = 1'b1;

    ctx_start(0);
    for (int run = 0; run < runs; run++) begin
      wait_mbox(1, 32'(run + 1));
      wait_cycles(30 + run);
      abort_group(1);
      wait_kill_end();
      wait_cycles(4);

      // Exactly the instructions in WB and MEM retire, a bank access of MEM
      // only if it was accepted before the first kill cycle
      if (squash_open) fail($sformatf("run %0d: no restart seen after the kill", run));
      if (squash_seen != squash_expect) begin
        fail($sformatf("run %0d: retired after the first kill cycle %p, expected %p", run, squash_seen,
                       squash_expect));
      end
      if (squash_owner_moved < squash_moved_min) squash_moved_min = squash_owner_moved;
      if (squash_owner_moved > squash_moved_max) squash_moved_max = squash_owner_moved;
      if (squash_final_moved != 2) begin
        fail($sformatf("run %0d: final owner of bank 13 changed %0d cycles after the first kill cycle, not 2", run,
                       squash_final_moved));
      end
      if (squash_owner_moved < 3) begin
        fail($sformatf("run %0d: bank 13 left the group %0d cycles after the first kill cycle", run,
                       squash_owner_moved));
      end

      // The bank holds what the retired stores wrote, and nothing of a squashed one
      for (int w = 0; w < 2; w++) begin
        bank_read(13, w, data);
        if (data !== squash_word[w]) begin
          fail($sformatf("run %0d: bank 13 word %0d holds %08h, the last retired store wrote %08h", run, w, data,
                         squash_word[w]));
        end
      end
      expect_reg(ctx_reg(0, CTX_FAULT), 32'hF, 32'h0, $sformatf("run %0d: fault cause of context 0", run));
      expect_reg(grp_reg(1, GRP_ABORTS), 32'hFFFF, 32'(run + 1), $sformatf("run %0d: aborts of group 1", run));
      post_sw(0);
    end
    squash_on = 1'b0;
    $display("bank 13 left the group %0d to %0d cycles after the first kill cycle", squash_moved_min,
             squash_moved_max);

    for (int kind = 0; kind < 2; kind++) begin
      for (int stage = 0; stage < SQ_STAGES; stage++) begin
        $display("%s in %s at the first kill cycle: %0d runs", kind == 0 ? "bank store" : "bank load",
                 stage_name[stage], squash_hits[kind][stage]);
        if (squash_hits[kind][stage] == 0) begin
          fail($sformatf("no run met a %s in %s", kind == 0 ? "bank store" : "bank load", stage_name[stage]));
        end
      end
    end
  endtask

  // Register window writes of the controller: a write forwarded to the
  // scheduler, front end or ak_mem is taken by its owner exactly five cycles
  // before the store's retire record
  localparam int REG_WRITE_TO_RETIRE = 5;

  bit          regtrace;
  logic [19:0] reg_write_addr[$];
  int unsigned reg_write_cycle[$];
  int unsigned reg_write_checked = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // A write answered with an error never retires
      while (reg_write_cycle.size() != 0 && cycle - reg_write_cycle[0] > REG_WRITE_TO_RETIRE) begin
        void'(reg_write_addr.pop_front());
        void'(reg_write_cycle.pop_front());
      end
      if (dut.retire_trace.valid && dut.retire_trace.mem_we && dut.retire_trace.mem_addr[19:16] == 4'h2) begin
        if (regtrace) $display("%0d: regtrace retire record of the store to %05h", cycle, dut.retire_trace.mem_addr);
        if (reg_write_addr.size() != 0 && reg_write_addr[0] == dut.retire_trace.mem_addr) begin
          void'(reg_write_addr.pop_front());
          if (cycle - reg_write_cycle[0] != REG_WRITE_TO_RETIRE) begin
            fail($sformatf("register write to %05h taken %0d cycles before its retire record, not %0d",
                           dut.retire_trace.mem_addr, cycle - reg_write_cycle[0], REG_WRITE_TO_RETIRE));
          end
          void'(reg_write_cycle.pop_front());
          reg_write_checked++;
        end
      end
      if (!dut.u_cfg.eng_from_apb_r &&
          ((dut.dfe_reg_req.valid && dut.dfe_reg_rsp.ready && dut.dfe_reg_req.write) ||
           (dut.sched_reg_req.valid && dut.sched_reg_rsp.ready && dut.sched_reg_req.write) ||
           (dut.mem_reg_req.valid && dut.mem_reg_rsp.ready && dut.mem_reg_req.write))) begin
        reg_write_addr.push_back(dut.u_cfg.eng_req_r.addr);
        reg_write_cycle.push_back(cycle);
        if (regtrace) $display("%0d: regtrace controller write taken by its owner, address %05h", cycle,
                               dut.u_cfg.eng_req_r.addr);
      end
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string prog;
    if (!$value$plusargs("test=%s", test)) test = "none";
    trace_on = $test$plusargs("trace");
    regtrace = $test$plusargs("regtrace");
    strict_yield = $test$plusargs("strict_yield");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    foreach (mbox[i]) mbox[i] = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($value$plusargs("prog=%s", prog)) load_program(prog);

    // Data memory is not cleared by reset
    for (int k = 0; k < 96; k++) apb_write(A_MBOX + 20'(4 * k), 32'h0);
    for (int k = 0; k < 16; k++) apb_write(A_CFG + 20'(4 * k), 32'h0);

    case (test)
      "fft":     test_fft();
      "latency": test_latency();
      "dr07":    test_dr07();
      "giveabort": test_give_abort();
      "handover": test_handover_load();
      "abortissue": test_abort_issue();
      "squash":  test_squash();
      "falsedetect": test_false_detect();
      "waitloops": test_wait_loops();
      "abortyield": test_abort_yield();
      "edfyield": test_edf_yield();
      "adjacent": test_adjacent();
      "boundsmiss": test_bounds_miss();
      "workers": test_workers();
      "ringstream": test_ring_stream();
      "fft4":    test_fft4();
      "fftkill": test_fft_kill();
      "divyield": test_div_yield();
      "abortall": test_abort_all();
      "bit":     test_bit();
      "jobs":    test_jobs();
      "pairs":   test_jobs();
      "badjob":  test_bad_job();
      "owedreturn": test_owed_return();
      "claimrelease": test_claim_release();
      "claimsweep": test_claim_release_sweep();
      "claimgive": test_claim_give();
      "ringgive": test_ring_give();
      "ringkill": test_ring_kill_sweep();
      "dmamove": test_dma_move();
      "dmafalse": test_dma_false_detect();
      "dmareset": test_dma_reset();
      "dmaabort8": test_dma_abort8();
      "dmalateb": test_dma_late_b();
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_cycles(20);
    if (reg_write_checked != 0) begin
      $display("controller register writes taken %0d cycles before their retire records: %0d checked",
               REG_WRITE_TO_RETIRE, reg_write_checked);
    end
    if (release_count != 0) begin
      $display("abort release: %0d aborts, longest %0d cycles from request to the last bank, unit slot and context",
               release_count, release_max);
    end
    if (errors == 0) $display("PASS %s after %0d cycles", test, cycle);
    else $error("FAIL %s: %0d errors", test, errors);
    $finish;
  end

endmodule
