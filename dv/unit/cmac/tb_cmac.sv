// =============================================================================
// tb_cmac.sv : ak_cmac unit testbench with behavioural banks
// =============================================================================

module tb;

  import ak_pkg::*;
  import ak_cmac_pkg::*;

  // ===========================================================================
  // Case data
  // ===========================================================================

  localparam int unsigned HEADER_WORDS = 8;
  localparam int unsigned JOB_WORDS = 32;
  localparam int unsigned MAX_JOBS = 320;
  localparam int unsigned PRELOAD_WORDS = 131072;
  localparam int unsigned NO_CPL = 8'hFF;

  logic        [31:0] case_words    [HEADER_WORDS + MAX_JOBS * JOB_WORDS];
  logic        [31:0] bank_init     [              NUM_BANK * BANK_WORDS];
  logic        [31:0] bank_expect   [              NUM_BANK * BANK_WORDS];
  logic        [31:0] ram           [              NUM_BANK * BANK_WORDS];
  logic        [31:0] preload       [                      PRELOAD_WORDS];

  int unsigned        num_jobs;
  int unsigned        reset_at;
  bit                 reset_done;
  int unsigned        backpressure;
  int unsigned        write_latency;
  int unsigned        watchdog;
  logic        [15:0] compare_mask;

  function automatic logic [31:0] job_word(int unsigned job, int unsigned index);
    return case_words[HEADER_WORDS+job*JOB_WORDS+index];
  endfunction

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic                       job_valid;
  job_t                       job;
  logic                       job_ready;
  logic                       idle;
  bank_stat_t [ NUM_BANK-1:0] bank_stat;
  strm_req_t  [NUM_CPORT-1:0] strm_req;
  strm_rsp_t  [NUM_CPORT-1:0] strm_rsp;
  strm_ctl_t  [NUM_CPORT-1:0] strm_ctl;
  logic                       cpl_valid;
  cpl_t                       cpl;
  logic                       cpl_ready;
  kill_t                      kill;
  logic                       kill_ack;

  ak_cmac #(
      .UNIT(UNIT_CMAC0)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_job_valid(job_valid),
      .i_job      (job),
      .o_job_ready(job_ready),
      .o_idle     (idle),
      .i_bank_stat(bank_stat),
      .o_strm_req (strm_req),
      .i_strm_rsp (strm_rsp),
      .o_strm_ctl (strm_ctl),
      .o_cpl_valid(cpl_valid),
      .o_cpl      (cpl),
      .i_cpl_ready(cpl_ready),
      .i_kill     (kill),
      .o_kill_ack (kill_ack)
  );

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ===========================================================================
  // Bank tickets
  // ===========================================================================

  logic [TICKET_W-1:0] ticket_next [NUM_BANK];
  logic [TICKET_W-1:0] ticket_serve[NUM_BANK];
  bit                  ticket_void [NUM_BANK] [8];

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANK; b++) begin
      bank_stat[b].ticket_serve <= ticket_serve[b];
      bank_stat[b].ticket_next  <= ticket_next[b];
    end
  end

  // ===========================================================================
  // Behavioural stream ports
  // ===========================================================================

  typedef struct {
    logic [NUM_LANE-1:0]              mask;
    logic [NUM_LANE-1:0][CWORD_W-1:0] data;
    logic                             last;
  } read_beat_t;

  typedef struct {
    int unsigned address;
    logic [31:0] data;
    int unsigned land;
    int unsigned port;
    bit          last;
  } write_t;

  bit          connected  [NUM_CPORT];
  sdesc_t      port_desc  [NUM_CPORT];
  int unsigned fetch_beat [NUM_CPORT];
  int unsigned write_beat [NUM_CPORT];
  int unsigned loads      [NUM_CPORT];
  int unsigned drops      [NUM_CPORT];
  bit          faulted    [NUM_CPORT];
  int unsigned fault_port;
  int unsigned fault_beat;
  read_beat_t  read_queue [NUM_CPORT] [$];
  write_t      pending    [        $];

  function automatic int unsigned elements(sdesc_t desc);
    return (desc.count == '0) ? BANK_WORDS : int'(desc.count);
  endfunction

  function automatic int unsigned digit_reverse(int unsigned value, int unsigned digits);
    int unsigned result = 0;
    for (int d = 0; d < digits; d++) begin
      result = (result << 2) | ((value >> (2 * d)) & 3);
    end
    return result;
  endfunction

  function automatic int unsigned bit_reverse(int unsigned value, int unsigned width);
    int unsigned result = 0;
    for (int b = 0; b < width; b++) begin
      result = (result << 1) | ((value >> b) & 1);
    end
    return result;
  endfunction

  // Address of element e of a descriptor: linear, bit-reversed, digit-reversed
  // and FFT stage modes
  function automatic int unsigned element_address(sdesc_t desc, int unsigned e);
    int unsigned digits;
    int unsigned position;
    int unsigned beat;
    int unsigned lane;
    int unsigned offset;
    int unsigned low;
    if (desc.mode == AM_BITREV) begin
      low = e & ((1 << desc.step[3:0]) - 1);
      return desc.base + (e - low) + bit_reverse(low, desc.step[3:0]);
    end
    if (desc.mode == AM_DIGITREV) begin
      low = e & ((1 << (2 * desc.step[2:0])) - 1);
      return desc.base + (e - low) + digit_reverse(low, desc.step[2:0]);
    end
    if (desc.mode == AM_FFT) begin
      digits = desc.step[2:0];
      position = desc.step[5:3];
      beat = e / 4;
      lane = e % 4;
      offset   = ((beat >> (2 * position)) << (2 * (position + 1))) | (lane << (2 * position))
               | (beat & ((1 << (2 * position)) - 1));
      if (desc.step[6]) begin
        offset = digit_reverse(offset, digits);
      end
      return desc.base + offset;
    end
    return desc.base + e;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_CPORT; p++) begin
        connected[p] = 1'b0;
        strm_rsp[p] <= '0;
        read_queue[p].delete();
      end
    end else begin
      for (int p = 0; p < NUM_CPORT; p++) begin
        strm_rsp_t next;
        next         = strm_rsp[p];
        next.wr_last = 1'b0;

        // Read beat taken
        if (strm_rsp[p].rd_valid && strm_req[p].rd_ready) begin
          void'(read_queue[p].pop_front());
        end

        // Write beat taken
        if (strm_req[p].wr_valid && strm_rsp[p].wr_ready) begin
          if (!connected[p] || port_desc[p].dir != DIR_WRITE) begin
            $error("port %0d: write beat while not connected for writing", p);
            errors++;
          end else begin
            automatic int unsigned count = elements(port_desc[p]);
            for (int m = 0; m < NUM_LANE; m++) begin
              automatic int unsigned e = write_beat[p] * 4 + m;
              if (e >= count && strm_req[p].wr_mask[m]) begin
                $error("port %0d: write lane %0d set past the count of %0d", p, m, count);
                errors++;
              end
              if (e < count && strm_req[p].wr_mask[m]) begin
                write_t w;
                w.address = port_desc[p].bank * BANK_WORDS + element_address(port_desc[p], e);
                w.data    = strm_req[p].wr_data[m];
                w.land    = cycle + write_latency;
                w.port    = p;
                w.last    = (write_beat[p] + 1) * 4 >= count;
                pending.push_back(w);
              end
            end
            write_beat[p]++;
          end
        end

        // Load and drop
        if (strm_ctl[p].load) begin
          connected[p]  = 1'b1;
          port_desc[p]  = strm_ctl[p].desc;
          fetch_beat[p] = 0;
          write_beat[p] = 0;
          loads[p]++;
          faulted[p] = 1'b0;
          read_queue[p].delete();
        end
        if (strm_ctl[p].drop) begin
          if (!connected[p]) begin
            $error("port %0d: drop while not connected", p);
            errors++;
          end
          connected[p] = 1'b0;
          faulted[p]   = 1'b0;
          drops[p]++;
          read_queue[p].delete();
          ticket_serve[strm_ctl[p].desc.bank] = ticket_serve[strm_ctl[p].desc.bank] + 1'b1;
        end

        // Bounds fault injected at a chosen beat of one port
        if (connected[p] && fault_port == p + 1 && !faulted[p]
            && fetch_beat[p] + write_beat[p] >= fault_beat) begin
          faulted[p] = 1'b1;
          fault_port = 0;
          read_queue[p].delete();
        end

        // Read fetch, one beat per cycle with a prefetch of four
        if (connected[p] && !faulted[p] && port_desc[p].dir == DIR_READ && read_queue[p].size() < 4
            && fetch_beat[p] * 4 < elements(
                port_desc[p]
            ) && !strm_ctl[p].load) begin
          read_beat_t beat;
          automatic int unsigned count = elements(port_desc[p]);
          beat.mask = '0;
          for (int m = 0; m < NUM_LANE; m++) begin
            automatic int unsigned e = fetch_beat[p] * 4 + m;
            beat.data[m] = 'x;
            if (e < count) begin
              beat.mask[m] = 1'b1;
              beat.data[m] = ram[port_desc[p].bank*BANK_WORDS+element_address(port_desc[p], e)];
            end
          end
          beat.last = (fetch_beat[p] + 1) * 4 >= count;
          fetch_beat[p]++;
          read_queue[p].push_back(beat);
        end

        // Response for the next cycle
        next.rd_valid = read_queue[p].size() != 0 && !chance(backpressure);
        if (read_queue[p].size() != 0) begin
          next.rd_mask = read_queue[p][0].mask;
          next.rd_data = read_queue[p][0].data;
          next.rd_last = read_queue[p][0].last;
        end
        next.fault = faulted[p];
        next.wr_ready = connected[p] && !faulted[p] && port_desc[p].dir == DIR_WRITE
                     && write_beat[p] * 4 < elements(port_desc[p]) && !chance(backpressure);
        strm_rsp[p] <= next;
      end

      // Writes reach the RAM
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (pending[i].land <= cycle) begin
          ram[pending[i].address] = pending[i].data;
          pending.delete(i);
        end
      end

      // Idle: generator finished and every write in the RAM
      for (int p = 0; p < NUM_CPORT; p++) begin
        automatic bit busy = 1'b0;
        if (connected[p] && !faulted[p]) begin
          if (port_desc[p].dir == DIR_READ) begin
            busy = fetch_beat[p] * 4 < elements(port_desc[p]) || read_queue[p].size() != 0;
          end else begin
            busy = write_beat[p] * 4 < elements(port_desc[p]);
          end
        end
        foreach (pending[i]) begin
          if (pending[i].port == p) begin
            busy = 1'b1;
          end
        end
        strm_rsp[p].idle <= !busy && !strm_ctl[p].load;
      end

      // Void tickets are skipped
      for (int b = 0; b < NUM_BANK; b++) begin
        if (ticket_void[b][ticket_serve[b]] && ticket_serve[b] != ticket_next[b]) begin
          ticket_void[b][ticket_serve[b]] = 1'b0;
          ticket_serve[b] = ticket_serve[b] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Job driver
  // ===========================================================================

  bit          job_seen_cpl[MAX_JOBS];
  int unsigned cpl_count;
  int unsigned issue_cycle [MAX_JOBS];

  function automatic job_t build_job(int unsigned index);
    job_t j;
    j            = '0;
    j.unit       = UNIT_CMAC0;
    j.op         = job_word(index, 0) [OP_W-1:0];
    j.param[0]   = job_word(index, 1);
    j.param[1]   = job_word(index, 31);
    j.desc_valid = job_word(index, 2) [NUM_DESC-1:0];
    for (int d = 0; d < 3; d++) begin
      j.desc[d] = {job_word(index, 4 + 2 * d) [27:0], job_word(index, 3 + 2 * d)};
    end
    j.group    = job_word(index, 9) [GROUP_W-1:0];
    j.ctx      = job_word(index, 10) [CTX_W-1:0];
    j.slot     = job_word(index, 11) [SLOT_W-1:0];
    j.deadline = job_word(index, 12);
    j.armed    = job_word(index, 13) [0];
    j.fast     = job_word(index, 14) [0];
    j.epoch    = job_word(index, 21) [EPOCH_W-1:0];
    return j;
  endfunction

  task automatic issue_jobs();
    for (int unsigned i = 0; i < num_jobs; i++) begin
      job_t j;
      repeat (job_word(i, 19)) @(posedge clk);
      if (job_word(i, 20) != 0) begin
        automatic int unsigned earlier = 0;
        for (int unsigned k = 0; k < i; k++) begin
          if (job_word(k, 15) != NO_CPL) earlier++;
        end
        while (cpl_count < earlier) @(posedge clk);
      end
      j = build_job(i);
      if (job_word(i, 29) == 1) begin
        while (!reset_done) @(negedge clk);
      end else if (job_word(i, 29) == 2) begin
        while (rst_n) @(negedge clk);
      end
      if (job_word(i, 23) != 0) begin
        for (int unsigned w = 0; w < job_word(i, 24); w++) begin
          ram[job_word(i, 25)*BANK_WORDS+job_word(i, 26)+w] = preload[job_word(i, 23)-1+w];
        end
      end
      for (int d = 0; d < 3; d++) begin
        if (j.desc_valid[d]) begin
          j.ticket[d] = ticket_next[j.desc[d].bank];
        end
      end
      // Drive and sample between edges, so the handshake is seen the same
      // way whichever order the simulator runs the clocked processes in.
      @(negedge clk);
      while (j.fast && !idle) @(negedge clk);
      job_valid = 1'b1;
      job       = j;
      while (!job_ready) @(negedge clk);
      @(posedge clk);
      for (int d = 0; d < 3; d++) begin
        if (j.desc_valid[d]) begin
          ticket_next[j.desc[d].bank] = ticket_next[j.desc[d].bank] + 1'b1;
        end
      end
      issue_cycle[i] = cycle;
      if (job_word(i, 27) != 0) begin
        fault_port = job_word(i, 27);
        fault_beat = job_word(i, 28);
      end
      @(negedge clk);
      job_valid = 1'b0;

      // The fast path loads the generators in the cycle after the issue
      if (j.fast) begin
        for (int d = 0; d < 3; d++) begin
          if (j.desc_valid[d]) begin
            connected[d]  = 1'b1;
            port_desc[d]  = j.desc[d];
            fetch_beat[d] = 0;
            write_beat[d] = 0;
            read_queue[d].delete();
          end
        end
      end

      if (job_word(i, 18) != 0) begin
        automatic int unsigned victim = i;
        fork
          kill_job(victim);
        join_none
      end
    end
  endtask

  // ===========================================================================
  // Kill
  // ===========================================================================

  task automatic kill_job(int unsigned index);
    logic        [GROUP_W-1:0] group;
    int unsigned               start;
    group = job_word(index, 9) [GROUP_W-1:0];
    repeat (job_word(index, 18)) @(posedge clk);
    kill <= '{valid: 1'b1, groups: NUM_GROUP'(1) << group};
    start = cycle;
    @(posedge clk);
    @(posedge clk);
    while (!kill_ack) begin
      @(posedge clk);
      if (cycle - start > 200) begin
        $error("kill of group %0d: no acknowledge after 200 cycles", group);
        errors++;
        break;
      end
    end
    kill <= '0;

    // Queued jobs of the group leave void tickets behind
    repeat (64) @(posedge clk);
    for (int unsigned i = 0; i < num_jobs; i++) begin
      if (job_word(i, 9) [GROUP_W-1:0] == group && !job_seen_cpl[i] && issue_cycle[i] != 0) begin
        automatic job_t j = build_job(i);
        for (int d = 0; d < 3; d++) begin
          if (j.desc_valid[d]) begin
            logic [TICKET_W-1:0] t;
            t = ticket_serve[j.desc[d].bank];
            while (ticket_void[j.desc[d].bank][t]) t = t + 1'b1;
            ticket_void[j.desc[d].bank][t] = 1'b1;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Completion check
  // ===========================================================================

  int dump_fd;

  // Output vector of a finished FFT, for the SQNR measurement
  function automatic void dump_fft(int unsigned index);
    job_t        j;
    int unsigned size;
    int unsigned slot;
    j    = build_job(index);
    size = 16 << (2 * j.param[0][1:0]);
    slot = cpl.result[1][20];
    $fwrite(dump_fd, "job %0d %0d %08x %08x\n", index, cpl.status, cpl.result[0], cpl.result[1]);
    for (int unsigned w = 0; w < size; w++) begin
      $fwrite(dump_fd, "%08x\n", ram[j.desc[slot].bank*BANK_WORDS+j.desc[slot].base+w]);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        automatic bit found = 1'b0;
        for (int unsigned i = 0; i < num_jobs; i++) begin
          if (!job_seen_cpl[i] && issue_cycle[i] != 0 && cpl.ctx == job_word(
                  i, 10
              ) [CTX_W-1:0] && cpl.slot == job_word(
                  i, 11
              ) [SLOT_W-1:0] && cpl.epoch == job_word(
                  i, 21
              ) [EPOCH_W-1:0]) begin
            found = 1'b1;
            job_seen_cpl[i] = 1'b1;
            cpl_count++;
            if (job_word(i, 22) != 0 && job_word(i, 22) != cpl_count) begin
              $error("job %0d: completed as number %0d, expected %0d", i, cpl_count, job_word(i, 22
                     ));
              errors++;
            end
            if (dump_fd != 0 && job_word(i, 0) == 32'(CMAC_OP_FFT)) begin
              dump_fft(i);
            end
            $display("[%0d] job %0d complete: status %0d result %08x %08x, %0d cycles", cycle, i,
                     cpl.status, cpl.result[0], cpl.result[1], cycle - issue_cycle[i]);
            if (job_word(i, 15) == NO_CPL) begin
              $error("job %0d: completion not expected", i);
              errors++;
            end else if (cpl.status !== cpl_status_e'(job_word(
                    i, 15
                ) [2:0]) || cpl.result[0] !== job_word(
                    i, 16
                ) || cpl.result[1] !== job_word(
                    i, 17
                ) || cpl.unit !== UNIT_CMAC0 || cpl.group !== job_word(
                    i, 9
                ) [GROUP_W-1:0]) begin
              $error("job %0d: completion status %0d %08x %08x, expected %0d %08x %08x", i,
                     cpl.status, cpl.result[0], cpl.result[1], job_word(i, 15), job_word(i, 16),
                     job_word(i, 17));
              errors++;
            end
            if (job_word(i, 30) != 0 && cycle - issue_cycle[i] > job_word(i, 30)) begin
              $error("job %0d: completed after %0d cycles, limit %0d", i, cycle - issue_cycle[i],
                     job_word(i, 30));
              errors++;
            end
            break;
          end
        end
        if (!found) begin
          $error("completion for ctx %0d slot %0d matches no job", cpl.ctx, cpl.slot);
          errors++;
        end
      end
      cpl_ready <= !chance(backpressure);
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string case_dir;
    string dump_file;
    int unsigned expected_cpl;

    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "no +case=DIR");
    end
    $readmemh({case_dir, "/case.hex"}, case_words);
    $readmemh({case_dir, "/bank_init.hex"}, bank_init);
    $readmemh({case_dir, "/bank_expect.hex"}, bank_expect);
    if (case_words[6] != 0) begin
      $readmemh({case_dir, "/preload.hex"}, preload);
    end
    if ($value$plusargs("dump=%s", dump_file)) begin
      dump_fd = $fopen(dump_file, "w");
    end
    num_jobs = case_words[0];
    if ($isunknown(case_words[0]) || case_words[0] == 0) begin
      $fatal(1, "case %s has no jobs or could not be read", case_dir);
    end
    backpressure  = case_words[1];
    write_latency = case_words[2];
    watchdog      = case_words[3];
    compare_mask  = case_words[4][15:0];
    fault_port    = 0;
    void'($urandom(case_words[5]));
    foreach (ram[i]) ram[i] = bank_init[i];
    for (int b = 0; b < NUM_BANK; b++) begin
      ticket_next[b]  = '0;
      ticket_serve[b] = '0;
      for (int t = 0; t < 8; t++) ticket_void[b][t] = 1'b0;
    end
    bank_stat = '0;
    job_valid = 1'b0;
    job       = '0;
    kill      = '0;
    cycle     = 0;
    errors    = 0;
    cpl_count = 0;

    rst_n     = 1'b0;
    repeat (4) @(posedge clk);
    if (job_ready !== 1'b0) begin
      $error("job ready in reset");
      errors++;
    end
    rst_n <= 1'b1;
    reset_at = case_words[7];

    issue_jobs();

    expected_cpl = 0;
    for (int unsigned i = 0; i < num_jobs; i++) begin
      if (job_word(i, 15) != NO_CPL) expected_cpl++;
    end
    while (cpl_count < expected_cpl || !idle || kill.valid || pending.size() != 0) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);

    // Final checks
    for (int p = 0; p < NUM_CPORT; p++) begin
      if (connected[p]) begin
        $error("port %0d still connected at the end", p);
        errors++;
      end
    end
    for (int b = 0; b < NUM_BANK; b++) begin
      if (ticket_serve[b] != ticket_next[b]) begin
        $error("bank %0d: serve %0d next %0d at the end", b, ticket_serve[b], ticket_next[b]);
        errors++;
      end
    end
    for (int unsigned w = 0; w < NUM_BANK * BANK_WORDS; w++) begin
      if (compare_mask[w/BANK_WORDS] && ram[w] !== bank_expect[w]) begin
        if (errors < 20) begin
          $error("bank %0d word %0d: %08x, expected %08x", w / BANK_WORDS, w % BANK_WORDS, ram[w],
                 bank_expect[w]);
        end
        errors++;
      end
    end

    if (errors != 0) begin
      $error("FAIL: %0d errors in %0d cycles", errors, cycle);
    end else begin
      if (dump_fd != 0) begin
        $fclose(dump_fd);
      end
      $display("PASS: %0d jobs in %0d cycles", num_jobs, cycle);
    end
    $finish;
  end

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================

  // The reset lasts +reset_cycles edges (three by default). With
  // +reset_at_edge it is driven just after the rising edge, as a reset flop
  // drives it, instead of at the falling edge.
  initial begin
    int unsigned reset_cycles;
    bit          at_edge;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    at_edge    = $test$plusargs("reset_at_edge");
    reset_done = 1'b0;
    wait (reset_at != 0);
    while (cycle < reset_at) @(negedge clk);
    if (at_edge) begin
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (reset_cycles) @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
    end else begin
      rst_n = 1'b0;
      repeat (reset_cycles) @(negedge clk);
    end
    for (int b = 0; b < NUM_BANK; b++) begin
      ticket_next[b]  = '0;
      ticket_serve[b] = '0;
      for (int t = 0; t < 8; t++) ticket_void[b][t] = 1'b0;
    end
    pending.delete();
    fault_port = 0;
    rst_n      = 1'b1;
    reset_done = 1'b1;
  end

  // No transfer is taken while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && (job_ready || cpl_valid || strm_ctl[0].load || strm_ctl[1].load
                   || strm_ctl[2].load)) begin
      $error("transfer offered in reset");
      errors++;
    end
  end

  // Connection trace
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace) begin
      for (int p = 0; p < NUM_CPORT; p++) begin
        if (strm_ctl[p].load || strm_ctl[p].drop) begin
          $display("[%0d] port %0d %s bank %0d mode %0d dir %0d step %03x", cycle, p,
                   strm_ctl[p].load ? "load" : "drop", strm_ctl[p].desc.bank,
                   strm_ctl[p].desc.mode, strm_ctl[p].desc.dir, strm_ctl[p].desc.step);
        end
      end
      if (job_valid && job_ready) begin
        $display("[%0d] issue group %0d ctx %0d fast %0d", cycle, job.group, job.ctx, job.fast);
      end
      if (kill.valid) begin
        $display("[%0d] kill groups %08x ack %0d", cycle, kill.groups, kill_ack);
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (watchdog != 0 && cycle > watchdog) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

endmodule
