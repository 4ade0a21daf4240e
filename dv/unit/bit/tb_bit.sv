// =============================================================================
// tb_bit.sv : ak_bit unit testbench through the memory unit
// =============================================================================

module tb_bit;

  import ak_pkg::*;
  import ak_bit_pkg::*;

  // ===========================================================================
  // Case data
  // ===========================================================================

  localparam int unsigned HEADER_WORDS = 8;
  localparam int unsigned JOB_WORDS = 32;
  localparam int unsigned MAX_JOBS = 64;

  localparam int unsigned ACT_NONE = 0;
  localparam int unsigned ACT_KILL = 1;
  localparam int unsigned ACT_RESET = 2;

  localparam int unsigned W_OP = 0;
  localparam int unsigned W_PARAM = 1;
  localparam int unsigned W_VALID = 5;
  localparam int unsigned W_DESC = 6;
  localparam int unsigned W_GROUP = 14;
  localparam int unsigned W_FAST = 15;
  localparam int unsigned W_STATUS = 16;
  localparam int unsigned W_RESULT = 17;
  localparam int unsigned W_ACTION = 19;
  localparam int unsigned W_OFFSET = 20;
  localparam int unsigned W_ISSUE = 21;
  localparam int unsigned W_EXPECT = 22;

  logic [31:0] case_words[HEADER_WORDS + MAX_JOBS * JOB_WORDS];
  logic [31:0] bank_init[NUM_BANK * BANK_WORDS];
  logic [31:0] bank_expect[NUM_BANK * BANK_WORDS];
  logic [ 3:0] bank_care[NUM_BANK * BANK_WORDS];
  logic [31:0] bank_seen[NUM_BANK * BANK_WORDS];

  function automatic logic [31:0] job_word(int unsigned job, int unsigned index);
    return case_words[HEADER_WORDS+job*JOB_WORDS+index];
  endfunction

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================

  // Delays are whole time units, because a fractional one rounds to the
  // clock edge at a precision of one unit and races it
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  strm_req_t   [NUM_PORT-1:0]  mem_req;
  strm_rsp_t   [NUM_PORT-1:0]  mem_rsp;
  strm_ctl_t   [NUM_PORT-1:0]  mem_ctl;
  logic        [NUM_UNIT-1:0]  unit_job_valid;
  logic        [NUM_UNIT-1:0]  unit_job_ready;
  job_t                        job;
  own_op_t                     own_op;
  bank_stat_t  [NUM_BANK-1:0]  bank_stat;
  scalar_rsp_t                 dbg_rsp;
  scalar_rsp_t                 ctl_rsp;
  bus_rsp_t                    reg_rsp;
  kill_t                       kill;
  logic                        mem_kill_ack;
  logic                        bit_kill_ack;
  logic                        cpl_valid;
  cpl_t                        cpl;
  logic                        cpl_ready;
  logic                        idle;
  logic                        job_ready;

  ak_mem u_mem (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_strm_req      (mem_req),
      .o_strm_rsp      (mem_rsp),
      .i_strm_ctl      (mem_ctl),
      .i_dma_wr_bank   ('0),
      .i_job_valid     (unit_job_valid),
      .i_job_ready     (unit_job_ready),
      .i_job           (job),
      .i_own_op        (own_op),
      .o_bank_stat     (bank_stat),
      .o_ev_post       (),
      .i_kill          (kill),
      .o_kill_ack      (mem_kill_ack),
      .i_cap_wr        ('0),
      .i_cap_chan      ('0),
      .i_cap_own       ('0),
      .o_chan_home     (),
      .i_ctl_scalar_req('0),
      .o_ctl_scalar_rsp(ctl_rsp),
      .i_dbg_scalar_req('0),
      .o_dbg_scalar_rsp(dbg_rsp),
      .i_reg_req       ('0),
      .o_reg_rsp       (reg_rsp)
  );

  strm_req_t [NUM_BPORT-1:0] bit_req;
  strm_rsp_t [NUM_BPORT-1:0] bit_rsp;
  strm_ctl_t [NUM_BPORT-1:0] bit_ctl;

  ak_bit dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_job_valid(unit_job_valid[UNIT_BIT]),
      .i_job      (job),
      .o_job_ready(job_ready),
      .o_idle     (idle),
      .i_bank_stat(bank_stat),
      .o_strm_req (bit_req),
      .i_strm_rsp (bit_rsp),
      .o_strm_ctl (bit_ctl),
      .o_cpl_valid(cpl_valid),
      .o_cpl      (cpl),
      .i_cpl_ready(cpl_ready),
      .i_kill     (kill),
      .o_kill_ack (bit_kill_ack)
  );

  // ===========================================================================
  // Port stalls between the memory unit and the accelerator
  // ===========================================================================

  int unsigned    stall_percent;
  int unsigned    cpl_stall_percent;
  logic [NUM_BPORT-1:0] stall;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_BPORT; p++) begin
      stall[p] <= ($urandom % 100) < stall_percent;
    end
    cpl_ready <= ($urandom % 100) >= cpl_stall_percent;
  end

  always_comb begin
    mem_req = '0;
    mem_ctl = '0;
    for (int p = 0; p < NUM_BPORT; p++) begin
      mem_req[PORT_BIT_IN+p]          = bit_req[p];
      mem_req[PORT_BIT_IN+p].rd_ready = bit_req[p].rd_ready && !stall[p];
      mem_req[PORT_BIT_IN+p].wr_valid = bit_req[p].wr_valid && !stall[p];
      mem_ctl[PORT_BIT_IN+p]          = bit_ctl[p];
      bit_rsp[p]                      = mem_rsp[PORT_BIT_IN+p];
      bit_rsp[p].rd_valid             = mem_rsp[PORT_BIT_IN+p].rd_valid && !stall[p];
      bit_rsp[p].wr_ready             = mem_rsp[PORT_BIT_IN+p].wr_ready && !stall[p];
    end
    unit_job_ready = '0;
    unit_job_ready[UNIT_BIT] = job_ready;
  end

  int unsigned cycle;
  int unsigned errors;
  int unsigned reset_cycles;
  bit          reset_at_edge;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Bank contents by back door, through the sub-bank map
  // ===========================================================================

  event load_banks;
  event read_banks;

  function automatic int unsigned sub_of(int unsigned a);
    return ((a & 3) + ((a >> 2) & 3) + ((a >> 4) & 3) + ((a >> 6) & 3) + ((a >> 8) & 3)) % 4;
  endfunction

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_door
    for (genvar s = 0; s < NUM_SUB; s++) begin : g_sub
      always @(load_banks) begin
        for (int a = 0; a < BANK_WORDS; a++) begin
          if (sub_of(a) == s) u_mem.g_bank[b].u_bank.g_sub[s].u_ram.mem_r[a>>2] = bank_init[b*BANK_WORDS+a];
        end
      end
      always @(read_banks) begin
        for (int a = 0; a < BANK_WORDS; a++) begin
          if (sub_of(a) == s) bank_seen[b*BANK_WORDS+a] = u_mem.g_bank[b].u_bank.g_sub[s].u_ram.mem_r[a>>2];
        end
      end
    end
  end

  // ===========================================================================
  // Completions
  // ===========================================================================

  typedef struct {
    cpl_status_e status;
    logic [31:0] result0;
    logic [31:0] result1;
    bit          seen;
  } record_t;

  record_t     records      [MAX_JOBS];
  int unsigned tag_job      [32];
  bit          tag_busy     [32];
  int unsigned completions;
  int unsigned last_cpl_cycle;

  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) begin
      automatic int unsigned tag = {cpl.slot, cpl.ctx};
      if (cpl.unit !== UNIT_BIT) begin
        $error("completion with unit %0d", cpl.unit);
        errors++;
      end
      if (!tag_busy[tag]) begin
        $error("[%0d] completion for tag %0d, which has no job in flight", cycle, tag);
        errors++;
      end else begin
        automatic int unsigned i = tag_job[tag];
        records[i].status  = cpl.status;
        records[i].result0 = cpl.result[0];
        records[i].result1 = cpl.result[1];
        records[i].seen    = 1'b1;
        tag_busy[tag]      = 1'b0;
        completions++;
        last_cpl_cycle = cycle;
        $display("[%0d] job %0d complete: status %0d result %08x %08x", cycle, i, cpl.status,
                 cpl.result[0], cpl.result[1]);
      end
    end
  end

  // ===========================================================================
  // Deinterleaver rate: cycles of each phase from its first beat to its end
  // ===========================================================================

  int unsigned rate_limit;
  int unsigned write_cycles;
  int unsigned read_cycles;
  bit          write_seen;
  int unsigned rate_fails;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_ctl.o_run_start) begin
        write_cycles = 0;
        read_cycles  = 0;
        write_seen   = 1'b0;
      end
      if (dut.u_deint.u_wr.in_take) write_seen = 1'b1;
      if (dut.u_deint.phase_r == 3'd1 && write_seen) write_cycles++;
      if (dut.u_deint.phase_r == 3'd2) read_cycles++;
      if (rate_limit != 0 && dut.u_deint.phase_r == 3'd3 && $past(dut.u_deint.phase_r) == 3'd2) begin
        automatic int unsigned llrs = dut.u_deint.i_llrs;
        $display("[%0d] deinterleave of %0d LLRs: write %0d cycles, read %0d cycles", cycle, llrs,
                 write_cycles, read_cycles);
        if (llrs >= 64 && (llrs < rate_limit * write_cycles || llrs < rate_limit * read_cycles)) begin
          $error("deinterleave of %0d LLRs below %0d LLRs per cycle", llrs, rate_limit);
          rate_fails++;
        end
      end
    end
  end

  // ===========================================================================
  // Kill and reset actions
  // ===========================================================================

  bit action_busy;

  task automatic wait_started(input int unsigned group);
    while (!(dut.u_ctl.state_r != 3'd0 && dut.u_ctl.job_r.group == GROUP_W'(group))) begin
      @(negedge clk);
    end
  endtask

  task automatic kill_group(input int unsigned group, input int unsigned offset);
    int unsigned start;
    wait_started(group);
    repeat (offset) @(negedge clk);
    kill = '0;
    kill.valid = 1'b1;
    kill.groups[group] = 1'b1;
    start = cycle;
    while (!(bit_kill_ack && mem_kill_ack)) begin
      @(negedge clk);
      if (cycle - start > 64) begin
        $error("kill of group %0d not acknowledged in 64 cycles", group);
        errors++;
        break;
      end
    end
    $display("[%0d] kill of group %0d acknowledged after %0d cycles", cycle, group, cycle - start);
    @(negedge clk);
    kill = '0;
    action_busy = 1'b0;
  endtask

  // ===========================================================================
  // Job issue
  // ===========================================================================

  function automatic job_t build_job(int unsigned i);
    job_t j;
    j            = '0;
    j.unit       = UNIT_BIT;
    j.op         = job_word(i, W_OP) [OP_W-1:0];
    for (int p = 0; p < NUM_PARAM; p++) j.param[p] = job_word(i, W_PARAM + p);
    j.desc_valid = job_word(i, W_VALID) [NUM_DESC-1:0];
    j.group      = GROUP_W'(job_word(i, W_GROUP));
    j.ctx        = CTX_W'(i % 8);
    j.slot       = SLOT_W'((i / 8) % 4);
    j.fast       = job_word(i, W_FAST) [0];
    for (int d = 0; d < NUM_DESC; d++) begin
      j.desc[d] = {job_word(i, W_DESC + 2 * d + 1) [27:0], job_word(i, W_DESC + 2 * d)};
    end
    return j;
  endfunction

  // Banks of the job that are FREE are claimed for its group, one per cycle
  task automatic claim_banks(input job_t j);
    for (int d = 0; d < NUM_DESC; d++) begin
      if (j.desc_valid[d] && bank_stat[j.desc[d].bank].owner_final.kind == OWN_FREE) begin
        own_op       = '0;
        own_op.valid = 1'b1;
        own_op.op    = BOP_CLAIM;
        own_op.bank  = j.desc[d].bank;
        own_op.group = j.group;
        @(negedge clk);
        own_op = '0;
        @(negedge clk);
      end
    end
  endtask

  task automatic offer(input job_t j);
    job_t offered;
    offered = j;
    unit_job_valid[UNIT_BIT] = 1'b1;
    forever begin
      for (int d = 0; d < NUM_DESC; d++) begin
        if (offered.desc_valid[d]) offered.ticket[d] = bank_stat[offered.desc[d].bank].ticket_next;
      end
      job = offered;
      #1;
      if (job_ready && rst_n) break;
      @(negedge clk);
    end
    @(negedge clk);
    unit_job_valid = '0;
  endtask

  // The controller's fast-start rule: unit idle, every bank quiet and owned
  function automatic bit fast_allowed(job_t j);
    if (!idle) return 1'b0;
    for (int d = 0; d < NUM_DESC; d++) begin
      if (j.desc_valid[d] && (!bank_stat[j.desc[d].bank].quiet
          || bank_stat[j.desc[d].bank].owner_final.kind != OWN_GROUP
          || bank_stat[j.desc[d].bank].owner_final.id != j.group)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit all_received(int unsigned upto);
    for (int unsigned k = 0; k < upto; k++) begin
      if (job_word(k, W_EXPECT) [0] && !records[k].seen) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string       case_dir;
    int unsigned num_jobs;
    int unsigned budget;
    int unsigned first_issue;
    bit          after_reset;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=DIR");
    $readmemh({case_dir, "/case.hex"}, case_words);
    $readmemh({case_dir, "/bank_init.hex"}, bank_init);
    $readmemh({case_dir, "/bank_expect.hex"}, bank_expect);
    $readmemh({case_dir, "/bank_care.hex"}, bank_care);
    num_jobs = case_words[0];
    if ($isunknown(case_words[0]) || case_words[0] == 0 || case_words[0] > MAX_JOBS) begin
      $fatal(1, "case %s has no jobs or could not be read", case_dir);
    end
    stall_percent     = case_words[1];
    cpl_stall_percent = case_words[2];
    budget            = case_words[3];
    rate_limit        = case_words[5];
    rate_fails        = 0;

    unit_job_valid = '0;
    job = '0;
    own_op = '0;
    kill = '0;
    cycle = 0;
    errors = 0;
    completions = 0;
    action_busy = 1'b0;
    after_reset = 1'b0;
    for (int t = 0; t < 32; t++) tag_busy[t] = 1'b0;
    for (int unsigned i = 0; i < MAX_JOBS; i++) records[i].seen = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    ->load_banks;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int unsigned i = 0; i < num_jobs; i++) begin
      job_t        j;
      int unsigned start;
      j = build_job(i);

      // Issue after every earlier completion, or at once
      if (!job_word(i, W_ISSUE) [0] && !after_reset) begin
        start = cycle;
        while (!all_received(i) || action_busy || !idle) begin
          @(negedge clk);
          if (cycle - start > 100000) $fatal(1, "job %0d: earlier completions missing", i);
        end
      end

      if (after_reset) begin
        // Offered in the first cycle after reset, with the claim of its one bank
        if (j.desc_valid != 4'b0001) $fatal(1, "job %0d after reset must name one bank", i);
        own_op       = '0;
        own_op.valid = 1'b1;
        own_op.op    = BOP_CLAIM;
        own_op.bank  = j.desc[0].bank;
        own_op.group = j.group;
        fork
          begin
            @(negedge clk);
            own_op = '0;
          end
        join_none
        after_reset = 1'b0;
      end else begin
        claim_banks(j);
        while (j.fast && !fast_allowed(j)) @(negedge clk);
      end

      if (i == 0) first_issue = cycle;
      tag_job[{j.slot, j.ctx}]  = i;
      tag_busy[{j.slot, j.ctx}] = job_word(i, W_EXPECT) [0];
      offer(j);

      case (job_word(i, W_ACTION))
        ACT_KILL: begin
          automatic int unsigned group = job_word(i, W_GROUP);
          automatic int unsigned offset = job_word(i, W_OFFSET);
          action_busy = 1'b1;
          fork
            kill_group(group, offset);
          join_none
        end
        ACT_RESET: begin
          wait_started(job_word(i, W_GROUP));
          repeat (job_word(i, W_OFFSET)) @(negedge clk);
          if (reset_at_edge) begin
            @(posedge clk);
            rst_n <= 1'b0;
            repeat (reset_cycles) @(posedge clk);
            rst_n <= 1'b1;
            @(negedge clk);
          end else begin
            rst_n = 1'b0;
            repeat (reset_cycles) @(negedge clk);
          end
          for (int t = 0; t < 32; t++) tag_busy[t] = 1'b0;
          rst_n = 1'b1;
          after_reset = 1'b1;
          $display("[%0d] reset in mid-job %0d", cycle, i);
        end
        default: ;
      endcase
    end

    // Every expected completion
    begin
      int unsigned start;
      start = cycle;
      while (!all_received(num_jobs) || action_busy) begin
        @(negedge clk);
        if (cycle - start > 200000) begin
          $error("completions missing at the end");
          errors++;
          break;
        end
      end
    end
    repeat (20) @(negedge clk);

    for (int unsigned i = 0; i < num_jobs; i++) begin
      if (!job_word(i, W_EXPECT) [0]) begin
        if (records[i].seen) begin
          $error("job %0d: completion %0d, expected none", i, records[i].status);
          errors++;
        end
      end else if (records[i].status !== cpl_status_e'(job_word(i, W_STATUS) [2:0])
                   || records[i].result0 !== job_word(i, W_RESULT)
                   || records[i].result1 !== job_word(i, W_RESULT + 1)) begin
        $error("job %0d (op %0d): completion %0d %08x %08x, expected %0d %08x %08x", i,
               job_word(i, W_OP), records[i].status, records[i].result0, records[i].result1,
               job_word(i, W_STATUS), job_word(i, W_RESULT), job_word(i, W_RESULT + 1));
        errors++;
      end
    end

    errors += rate_fails;

    if (budget != 0) begin
      $display("budget: %0d cycles from the first issue to the last completion, limit %0d",
               last_cpl_cycle - first_issue, budget);
      if (last_cpl_cycle - first_issue > budget) begin
        $error("budget exceeded");
        errors++;
      end
    end

    // Bank contents
    ->read_banks;
    #1;
    for (int a = 0; a < NUM_BANK * BANK_WORDS; a++) begin
      if (bank_care[a][0] && bank_seen[a] !== bank_expect[a]) begin
        if (errors < 20) begin
          $error("bank %0d word %0d: %08x, expected %08x", a / BANK_WORDS, a % BANK_WORDS,
                 bank_seen[a], bank_expect[a]);
        end
        errors++;
      end
    end

    if (errors != 0) $error("FAIL: %0d errors in %0d cycles", errors, cycle);
    else $display("PASS: %0d jobs in %0d cycles", num_jobs, cycle);
    $finish;
  end

  // Trace of the job sequencer, with +trace
  bit trace;
  initial trace = $test$plusargs("trace");

  // The mid-job reset lasts +reset_cycles edges (three by default). With
  // +reset_at_edge it is driven just after the rising edge, as a reset flop
  // drives it, instead of at the falling edge.
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    reset_at_edge = $test$plusargs("reset_at_edge");
  end
  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display("[%0d] st %0d go %0b in %0b/%0b out %0b/%0b idle %0b tab %0b/%0b deint ph %0d wr_left %0d rd_left %0d word act %0b fin %0b done %0b oq %0d",
               cycle, dut.u_ctl.state_r, dut.go, bit_rsp[0].rd_valid, bit_req[0].rd_ready,
               bit_req[1].wr_valid, bit_rsp[1].wr_ready, bit_rsp[1].idle,
               bit_rsp[2].rd_valid, bit_req[2].rd_ready,
               dut.u_deint.phase_r, dut.u_deint.u_wr.wr_left_r, dut.u_deint.u_rd.rd_left_r,
               dut.u_word.active_r, dut.u_word.finish_r, dut.u_word.done_r, dut.u_oq.count_r);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > 1000000) $fatal(1, "watchdog: %0d cycles", cycle);
  end

endmodule
