// =============================================================================
// tb_vit.sv : ak_vit unit testbench with behavioural banks
// =============================================================================

module tb;

  import ak_pkg::*;
  import ak_vit_pkg::*;

  // ===========================================================================
  // Case data
  // ===========================================================================

  localparam int unsigned HEADER_WORDS = 8;
  localparam int unsigned JOB_WORDS = 32;
  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned MAX_PRELOAD = 131072;
  localparam int unsigned MAX_EXPECT = 65536;
  localparam int unsigned NO_CHECK = 8'hFF;
  localparam int unsigned WRITE_LATENCY = 3;
  localparam int unsigned LOAD_LATENCY = 6;
  localparam logic [15:0] STATE_MARKER = 16'h7E11;

  logic        [31:0] case_words   [HEADER_WORDS + MAX_JOBS * JOB_WORDS];
  logic        [31:0] preload      [                        MAX_PRELOAD];
  logic        [31:0] expect_list  [                     2 * MAX_EXPECT];
  logic        [31:0] ram          [              NUM_BANK * BANK_WORDS];

  int unsigned        num_jobs;
  int unsigned        backpressure;
  int unsigned        watchdog;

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
  strm_req_t  [NUM_VPORT-1:0] strm_req;
  strm_rsp_t  [NUM_VPORT-1:0] strm_rsp;
  strm_ctl_t  [NUM_VPORT-1:0] strm_ctl;
  strm_ctl_t  [NUM_VPORT-1:0] mem_ctl;
  logic                       cpl_valid;
  cpl_t                       cpl;
  logic                       cpl_ready;
  kill_t                      kill;
  logic                       kill_ack;

  ak_vit dut (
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

  // Every ticket is served, so a queued job is ready at once
  assign bank_stat = '0;

  // ===========================================================================
  // Behavioural stream ports, linear mode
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
    bit          written;
  } write_t;

  bit          connected [NUM_VPORT];
  sdesc_t      port_desc [NUM_VPORT];
  int unsigned fetch_elem[NUM_VPORT];
  int unsigned write_elem[NUM_VPORT];
  int unsigned ready_at  [NUM_VPORT];
  bit          faulted   [NUM_VPORT];
  bit          offered   [NUM_VPORT];
  read_beat_t  read_queue[NUM_VPORT] [$];
  write_t      pending   [        $];

  function automatic int unsigned elements(sdesc_t desc);
    return (desc.count == '0) ? BANK_WORDS : int'(desc.count);
  endfunction

  function automatic bit out_of_window(sdesc_t desc, int unsigned e);
    automatic int unsigned a = desc.base + e;
    return a > 1023 || a < desc.lo || a > desc.hi;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_VPORT; p++) begin
        connected[p] = 1'b0;
        offered[p]   = 1'b0;
        strm_rsp[p] <= '0;
        read_queue[p].delete();
      end
      pending.delete();
      mem_ctl <= '0;
    end else begin
      for (int p = 0; p < NUM_VPORT; p++) begin
        strm_rsp_t next;
        next         = strm_rsp[p];
        next.wr_last = 1'b0;

        // Read beat taken
        if (strm_rsp[p].rd_valid && strm_req[p].rd_ready) begin
          void'(read_queue[p].pop_front());
          offered[p] = 1'b0;
        end

        // Write beat taken, and dropped in the cycle of a restart
        if (strm_req[p].wr_valid && strm_rsp[p].wr_ready && !mem_ctl[p].load) begin
          if (!connected[p] || port_desc[p].dir != DIR_WRITE) begin
            $error("port %0d: write beat while not connected for writing", p);
            errors++;
          end else begin
            automatic int unsigned count = elements(port_desc[p]);
            for (int m = 0; m < NUM_LANE; m++) begin
              automatic int unsigned e = write_elem[p] + m;
              if (e < count && !faulted[p]) begin
                if (out_of_window(port_desc[p], e)) begin
                  faulted[p] = 1'b1;
                end else begin
                  write_t w;
                  w.address = port_desc[p].bank * BANK_WORDS + port_desc[p].base + e;
                  w.data    = strm_req[p].wr_data[m];
                  w.land    = cycle + WRITE_LATENCY;
                  w.port    = p;
                  w.last    = e == count - 1;
                  w.written = strm_req[p].wr_mask[m];
                  pending.push_back(w);
                end
              end
            end
            write_elem[p] += 4;
          end
        end

        // Load and drop
        if (mem_ctl[p].load) begin
          connected[p]  = 1'b1;
          port_desc[p]  = mem_ctl[p].desc;
          fetch_elem[p] = 0;
          write_elem[p] = 0;
          ready_at[p]   = cycle + LOAD_LATENCY;
          faulted[p]    = 1'b0;
          offered[p]    = 1'b0;
          read_queue[p].delete();
        end
        if (mem_ctl[p].drop) begin
          if (!connected[p]) begin
            $error("port %0d: drop while not connected", p);
            errors++;
          end
          connected[p] = 1'b0;
          faulted[p]   = 1'b0;
          offered[p]   = 1'b0;
          read_queue[p].delete();
          for (int i = pending.size() - 1; i >= 0; i--) begin
            if (pending[i].port == p) pending.delete(i);
          end
        end

        // Read fetch, one beat per cycle with a prefetch of four
        if (connected[p] && !faulted[p] && port_desc[p].dir == DIR_READ
            && read_queue[p].size() < 4 && cycle >= ready_at[p]
            && fetch_elem[p] < elements(
                port_desc[p]
            ) && !mem_ctl[p].load) begin
          read_beat_t beat;
          automatic int unsigned count = elements(port_desc[p]);
          beat.mask = '0;
          for (int m = 0; m < NUM_LANE; m++) begin
            automatic int unsigned e = fetch_elem[p] + m;
            beat.data[m] = 'x;
            if (e < count) begin
              if (out_of_window(port_desc[p], e)) begin
                faulted[p] = 1'b1;
              end
              beat.mask[m] = 1'b1;
              beat.data[m] = ram[port_desc[p].bank*BANK_WORDS+port_desc[p].base+e];
            end
          end
          beat.last = fetch_elem[p] + 4 >= count;
          fetch_elem[p] += 4;
          if (!faulted[p]) begin
            read_queue[p].push_back(beat);
          end
        end

        // A beat once offered stays offered until taken
        if (read_queue[p].size() != 0 && (offered[p] || !chance(backpressure))) begin
          offered[p] = 1'b1;
        end
        next.rd_valid = offered[p];
        if (read_queue[p].size() != 0) begin
          next.rd_mask = read_queue[p][0].mask;
          next.rd_data = read_queue[p][0].data;
          next.rd_last = read_queue[p][0].last;
        end
        next.fault = faulted[p];
        next.wr_ready = connected[p] && !faulted[p] && port_desc[p].dir == DIR_WRITE
                     && write_elem[p] < elements(port_desc[p]) && cycle >= ready_at[p] &&
            !mem_ctl[p].load && !chance(backpressure);
        strm_rsp[p] <= next;
      end

      // Writes reach the RAM
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].land <= cycle) begin
          if (pending[i].written) begin
            ram[pending[i].address] = pending[i].data;
          end
          if (pending[i].last) begin
            strm_rsp[pending[i].port].wr_last <= 1'b1;
          end
          pending.delete(i);
          i--;
        end
      end

      // The memory unit registers load and drop before the banks see them
      mem_ctl <= strm_ctl;
    end
  end

  // ===========================================================================
  // Job driver
  // ===========================================================================

  bit          seen_cpl    [MAX_JOBS];
  bit          lost        [MAX_JOBS];
  int unsigned issue_cycle [MAX_JOBS];
  int unsigned start_cycle [MAX_JOBS];
  int unsigned cpl_count;
  int          running_job;

  function automatic job_t build_job(int unsigned index);
    job_t j;
    j      = '0;
    j.unit = UNIT_VIT;
    j.op   = job_word(index, 0) [OP_W-1:0];
    for (int w = 0; w < NUM_PARAM; w++) begin
      j.param[w] = job_word(index, 1 + w);
    end
    j.desc_valid = job_word(index, 5) [NUM_DESC-1:0];
    j.desc[0]    = {job_word(index, 7) [27:0], job_word(index, 6)};
    j.desc[1]    = {job_word(index, 9) [27:0], job_word(index, 8)};
    j.group      = job_word(index, 10) [GROUP_W-1:0];
    j.ctx        = job_word(index, 11) [CTX_W-1:0];
    j.slot       = job_word(index, 12) [SLOT_W-1:0];
    j.fast       = job_word(index, 13) [0];
    return j;
  endfunction

  function automatic int unsigned earlier_cpls(int unsigned index);
    automatic int unsigned n = 0;
    for (int unsigned k = 0; k < index; k++) begin
      if (seen_cpl[k] || lost[k]) n++;
    end
    return n;
  endfunction

  task automatic issue_jobs();
    for (int unsigned i = 0; i < num_jobs; i++) begin
      job_t j;
      if (job_word(i, 20) != 0) begin
        while (earlier_cpls(i) < i) @(posedge clk);
      end
      repeat (job_word(i, 21)) @(posedge clk);
      if (job_word(i, 28) != 0) begin
        check_stopped_area(i);
      end
      if (job_word(i, 24) != 0) begin
        for (int unsigned w = 0; w < job_word(i, 25); w++) begin
          ram[job_word(i, 26)*BANK_WORDS+job_word(i, 27)+w] = preload[job_word(i, 24)-1+w];
        end
      end
      j = build_job(i);

      // Drive and sample between edges
      @(negedge clk);
      while (j.fast && !idle) @(negedge clk);
      job_valid = 1'b1;
      job       = j;
      while (!job_ready) @(negedge clk);
      @(posedge clk);
      issue_cycle[i] = cycle;
      @(negedge clk);
      job_valid = 1'b0;

      // The memory unit loads a fast job's ports in the cycle after the issue
      if (j.fast) begin
        for (int p = 0; p < NUM_VPORT; p++) begin
          if (j.desc_valid[p]) begin
            connected[p]  = 1'b1;
            port_desc[p]  = j.desc[p];
            fetch_elem[p] = 0;
            write_elem[p] = 0;
            ready_at[p]   = cycle + LOAD_LATENCY;
            faulted[p]    = 1'b0;
            offered[p]    = 1'b0;
            read_queue[p].delete();
          end
        end
      end

      if (job_word(i, 19) != 0) begin
        automatic int unsigned victim = i;
        fork
          kill_job(victim);
        join_none
      end
      if (job_word(i, 23) != 0) begin
        reset_in_job(i);
      end
    end
  endtask

  // ===========================================================================
  // Kill and reset
  // ===========================================================================

  task automatic kill_job(int unsigned index);
    logic        [GROUP_W-1:0] group;
    int unsigned               start;
    group = job_word(index, 10) [GROUP_W-1:0];
    repeat (job_word(index, 19)) @(posedge clk);
    kill <= '{valid: 1'b1, groups: NUM_GROUP'(1) << group};
    start = cycle;
    @(posedge clk);
    while (!kill_ack) begin
      @(posedge clk);
      if (cycle - start > 4) begin
        $error("kill of group %0d: no acknowledge within 4 cycles", group);
        errors++;
        break;
      end
    end
    $display("[%0d] kill of group %0d acknowledged after %0d cycles", cycle, group, cycle - start);
    repeat (3) @(posedge clk);
    kill <= '0;
    // A killed job either completed as aborted or never started
    repeat (4) @(posedge clk);
    if (!seen_cpl[index]) begin
      lost[index] = 1'b1;
    end
  endtask

  // The reset lasts +reset_cycles edges (three by default). With
  // +reset_at_edge it is driven just after the rising edge, as a reset flop
  // drives it, instead of at the falling edge.
  task automatic reset_in_job(int unsigned index);
    int unsigned reset_cycles;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    repeat (job_word(index, 23)) @(negedge clk);
    if ($test$plusargs("reset_at_edge")) begin
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (reset_cycles) @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
    end else begin
      rst_n = 1'b0;
      repeat (reset_cycles) @(negedge clk);
    end
    if (!seen_cpl[index]) begin
      lost[index] = 1'b1;
    end
    rst_n = 1'b1;
    $display("[%0d] reset released during job %0d", cycle, index);
  endtask

  // ===========================================================================
  // State area left by a stopped job
  // ===========================================================================

  int unsigned area_old;
  int unsigned area_new;
  int unsigned area_unmarked;

  task automatic check_stopped_area(int unsigned index);
    automatic int unsigned words = job_word(index, 28);
    automatic int unsigned old_at = job_word(index, 29);
    automatic int unsigned new_at = job_word(index, 30);
    automatic int unsigned header = expect_list[2*old_at];
    automatic bit is_old = 1'b1;
    automatic bit is_new = 1'b1;
    for (int unsigned k = 0; k < words; k++) begin
      automatic int unsigned a = expect_list[2*(old_at+k)];
      if (ram[a] !== expect_list[2*(old_at+k)+1]) is_old = 1'b0;
      if (ram[a] !== expect_list[2*(new_at+k)+1]) is_new = 1'b0;
    end
    if (is_new) begin
      area_new++;
      $display("[%0d] before job %0d: stopped job left the new state area", cycle, index);
    end else if (is_old) begin
      area_old++;
      $display("[%0d] before job %0d: stopped job left the old state area", cycle, index);
    end else if (!$isunknown(ram[header]) && ram[header][31:16] !== STATE_MARKER) begin
      area_unmarked++;
      $display("[%0d] before job %0d: stopped job left a state area without marker", cycle, index);
    end else begin
      $error("before job %0d: area at bank %0d word %0d is not old, new or unmarked (header %08x)",
             index, header / BANK_WORDS, header % BANK_WORDS, ram[header]);
      errors++;
    end
  endtask

  // ===========================================================================
  // Completion check
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && dut.u_ctl.state_r == dut.u_ctl.ST_IDLE && dut.u_ctl.state_nxt != dut.u_ctl.ST_IDLE)
    begin
      for (int unsigned i = 0; i < num_jobs; i++) begin
        if (issue_cycle[i] != 0 && start_cycle[i] == 0 && !seen_cpl[i] && !lost[i]
            && dut.u_ctl.job_nxt.ctx == job_word(
                i, 11
            ) [CTX_W-1:0] && dut.u_ctl.job_nxt.slot == job_word(
                i, 12
            ) [SLOT_W-1:0]) begin
          start_cycle[i] = cycle;
          break;
        end
      end
    end
  end

  task automatic check_cpl(int unsigned i);
    automatic int unsigned mismatches = 0;
    automatic int unsigned took = cycle - start_cycle[i];
    $display("[%0d] job %0d complete: status %0d result %08x %08x, %0d cycles from start", cycle,
             i, cpl.status, cpl.result[0], cpl.result[1], took);
    if (job_word(i, 14) == NO_CHECK) begin
      if (cpl.status !== CST_ABORTED) begin
        $display("job %0d: unchecked job completed with status %0d", i, cpl.status);
      end
      return;
    end
    if (cpl.status !== cpl_status_e'(job_word(
            i, 14
        ) [2:0]) || cpl.unit !== UNIT_VIT || cpl.group !== job_word(
            i, 10
        ) [GROUP_W-1:0]) begin
      $error("job %0d: status %0d, expected %0d", i, cpl.status, job_word(i, 14));
      errors++;
      return;
    end
    if (job_word(
            i, 14
        ) == 32'(CST_DONE) && (cpl.result[0] !== job_word(
            i, 15
        ) || cpl.result[1] !== job_word(
            i, 16
        ))) begin
      $error("job %0d: result %08x %08x, expected %08x %08x", i, cpl.result[0], cpl.result[1],
             job_word(i, 15), job_word(i, 16));
      errors++;
    end
    for (int unsigned k = 0; k < job_word(i, 17); k++) begin
      automatic int unsigned a = expect_list[2*(job_word(i, 18)+k)];
      automatic logic [31:0] v = expect_list[2*(job_word(i, 18)+k)+1];
      if (ram[a] !== v) begin
        if (mismatches < 8) begin
          $error("job %0d: bank %0d word %0d is %08x, expected %08x", i, a / BANK_WORDS,
                 a % BANK_WORDS, ram[a], v);
        end
        mismatches++;
      end
    end
    errors += mismatches;
    if (job_word(i, 22) != 0) begin
      if (took > job_word(i, 22)) begin
        $error("job %0d: %0d cycles from start, limit %0d", i, took, job_word(i, 22));
        errors++;
      end else begin
        $display("THROUGHPUT: job %0d of %0d steps took %0d cycles from start, limit %0d", i,
                 job_word(i, 2) [11:0], took, job_word(i, 22));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        automatic bit found = 1'b0;
        for (int unsigned i = 0; i < num_jobs; i++) begin
          if (!seen_cpl[i] && !lost[i] && issue_cycle[i] != 0 && cpl.ctx == job_word(
                  i, 11
              ) [CTX_W-1:0] && cpl.slot == job_word(
                  i, 12
              ) [SLOT_W-1:0]) begin
            found       = 1'b1;
            seen_cpl[i] = 1'b1;
            cpl_count++;
            check_cpl(i);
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

    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "no +case=DIR");
    end
    $readmemh({case_dir, "/case.hex"}, case_words);
    $readmemh({case_dir, "/preload.hex"}, preload);
    $readmemh({case_dir, "/expect.hex"}, expect_list);
    num_jobs = case_words[0];
    if ($isunknown(case_words[0]) || case_words[0] == 0 || case_words[0] > MAX_JOBS) begin
      $fatal(1, "case %s has no jobs, more than %0d or could not be read", case_dir, MAX_JOBS);
    end
    backpressure = case_words[1];
    watchdog     = case_words[2];
    foreach (ram[i]) ram[i] = '0;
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

    issue_jobs();

    while (earlier_cpls(
        num_jobs
    ) < num_jobs || !idle || kill.valid || pending.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    for (int p = 0; p < NUM_VPORT; p++) begin
      if (connected[p]) begin
        $error("port %0d still connected at the end", p);
        errors++;
      end
    end

    if (errors != 0) begin
      $error("FAIL: %0d errors in %0d cycles", errors, cycle);
    end else begin
      $display("PASS: %0d jobs in %0d cycles", num_jobs, cycle);
      if (area_old + area_new + area_unmarked != 0) begin
        $display("stopped saves: %0d old, %0d new, %0d without marker", area_old, area_new,
                 area_unmarked);
      end
    end
    $finish;
  end

  // No transfer is taken while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n && (job_ready || cpl_valid || strm_ctl[0].load || strm_ctl[1].load
                   || strm_ctl[0].drop || strm_ctl[1].drop)) begin
      $error("transfer offered in reset");
      errors++;
    end
  end

  // Connection trace
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace) begin
      for (int p = 0; p < NUM_VPORT; p++) begin
        if (strm_ctl[p].load || strm_ctl[p].drop) begin
          $display("[%0d] port %0d %s bank %0d dir %0d base %0d count %0d", cycle, p,
                   strm_ctl[p].load ? "load" : "drop", strm_ctl[p].desc.bank, strm_ctl[p].desc.dir,
                   strm_ctl[p].desc.base, strm_ctl[p].desc.count);
        end
      end
      if (job_valid && job_ready) begin
        $display("[%0d] issue group %0d ctx %0d", cycle, job.group, job.ctx);
      end
      if (dut.acs_step) begin
        $display("[%0d] step bm %0d %0d %0d %0d pm0 %0d pm1 %0d", cycle, $signed(dut.bm[0]),
                 $signed(dut.bm[1]), $signed(dut.bm[2]), $signed(dut.bm[3]), dut.pm[11:0],
                 dut.pm[23:12]);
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
