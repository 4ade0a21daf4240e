// =============================================================================
// tb_cmac_mem.sv : ak_cmac jobs through the real memory unit
// =============================================================================

module tb_cmac_mem;

  import ak_pkg::*;
  import ak_cmac_pkg::*;

  // ===========================================================================
  // Case data
  // ===========================================================================

  localparam int unsigned HEADER_WORDS = 8;
  localparam int unsigned JOB_WORDS = 32;
  localparam int unsigned MAX_JOBS = 32;

  logic [31:0] case_words[HEADER_WORDS + MAX_JOBS * JOB_WORDS];
  logic [31:0] bank_init[NUM_BANK * BANK_WORDS];
  logic [31:0] bank_expect[NUM_BANK * BANK_WORDS];

  function automatic logic [31:0] job_word(int unsigned job, int unsigned index);
    return case_words[HEADER_WORDS+job*JOB_WORDS+index];
  endfunction

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  strm_req_t   [NUM_PORT-1:0] mem_req;
  strm_rsp_t   [NUM_PORT-1:0] mem_rsp;
  strm_ctl_t   [NUM_PORT-1:0] mem_ctl;
  logic        [NUM_UNIT-1:0] unit_job_valid;
  logic        [NUM_UNIT-1:0] unit_job_ready;
  job_t                       job;
  own_op_t                    own_op;
  bank_stat_t  [NUM_BANK-1:0] bank_stat;
  scalar_req_t                dbg_req;
  scalar_rsp_t                dbg_rsp;
  scalar_rsp_t                ctl_rsp;
  bus_rsp_t                   reg_rsp;
  kill_t                      kill;
  logic                       mem_kill_ack;
  logic                       cmac_kill_ack;
  logic                       cpl_valid;
  cpl_t                       cpl;
  logic                       idle;
  logic                       job_ready;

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
      .i_dbg_scalar_req(dbg_req),
      .o_dbg_scalar_rsp(dbg_rsp),
      .i_reg_req       ('0),
      .o_reg_rsp       (reg_rsp)
  );

  strm_req_t [NUM_CPORT-1:0] cmac_req;
  strm_ctl_t [NUM_CPORT-1:0] cmac_ctl;

  ak_cmac #(
      .UNIT(UNIT_CMAC0)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_job_valid(unit_job_valid[UNIT_CMAC0]),
      .i_job      (job),
      .o_job_ready(job_ready),
      .o_idle     (idle),
      .i_bank_stat(bank_stat),
      .o_strm_req (cmac_req),
      .i_strm_rsp (mem_rsp[PORT_CMAC0_D:PORT_CMAC0_A]),
      .o_strm_ctl (cmac_ctl),
      .o_cpl_valid(cpl_valid),
      .o_cpl      (cpl),
      .i_cpl_ready(1'b1),
      .i_kill     (kill),
      .o_kill_ack (cmac_kill_ack)
  );

  always_comb begin
    mem_req = '0;
    mem_ctl = '0;
    for (int p = 0; p < NUM_CPORT; p++) begin
      mem_req[PORT_CMAC0_A+p] = cmac_req[p];
      mem_ctl[PORT_CMAC0_A+p] = cmac_ctl[p];
    end
    unit_job_ready = '0;
    unit_job_ready[UNIT_CMAC0] = job_ready;
  end

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Debug word access
  // ===========================================================================

  task automatic debug_access(input bit write, input int unsigned bank, input int unsigned word,
                              input logic [31:0] wdata, output logic [31:0] rdata);
    @(negedge clk);
    dbg_req        = '0;
    dbg_req.valid  = 1'b1;
    dbg_req.write  = write;
    dbg_req.strobe = 4'hF;
    dbg_req.bank   = BANK_W'(bank);
    dbg_req.word   = WORD_AW'(word);
    dbg_req.wdata  = wdata;
    dbg_req.debug  = 1'b1;
    while (!dbg_rsp.ready) @(negedge clk);
    @(negedge clk);
    dbg_req.valid = 1'b0;
    while (!dbg_rsp.rvalid) @(negedge clk);
    rdata = dbg_rsp.rdata;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  int unsigned cpl_count;
  cpl_t        last_cpl;

  always @(posedge clk) begin
    if (cpl_valid) begin
      cpl_count <= cpl_count + 1;
      last_cpl  <= cpl;
    end
  end

  initial begin
    string              case_dir;
    int unsigned        num_jobs;
    logic        [31:0] data;
    logic        [15:0] used;

    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=DIR");
    $readmemh({case_dir, "/case.hex"}, case_words);
    $readmemh({case_dir, "/bank_init.hex"}, bank_init);
    $readmemh({case_dir, "/bank_expect.hex"}, bank_expect);
    num_jobs = case_words[0];
    if ($isunknown(case_words[0]) || case_words[0] == 0) begin
      $fatal(1, "case %s has no jobs or could not be read", case_dir);
    end

    unit_job_valid = '0;
    job = '0;
    own_op = '0;
    dbg_req = '0;
    kill = '0;
    cycle = 0;
    errors = 0;
    cpl_count = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Banks named by the jobs, claimed by group 1 and filled
    used  = '0;
    for (int unsigned i = 0; i < num_jobs; i++) begin
      for (int d = 0; d < 3; d++) begin
        if (job_word(i, 2) [d]) used[job_word(i, 4+2*d) [23:20]] = 1'b1;
      end
    end
    for (int b = 0; b < NUM_BANK; b++) begin
      if (!used[b]) continue;
      @(negedge clk);
      own_op       = '0;
      own_op.valid = 1'b1;
      own_op.op    = BOP_CLAIM;
      own_op.bank  = BANK_W'(b);
      own_op.group = GROUP_W'(1);
      @(negedge clk);
      own_op = '0;
      for (int w = 0; w < BANK_WORDS; w++) begin
        debug_access(1'b1, b, w, bank_init[b*BANK_WORDS+w], data);
      end
    end
    $display("[%0d] banks %04x claimed and loaded", cycle, used);

    // Jobs one at a time
    for (int unsigned i = 0; i < num_jobs; i++) begin
      job_t j;
      int unsigned start;
      j            = '0;
      j.unit       = UNIT_CMAC0;
      j.op         = job_word(i, 0) [OP_W-1:0];
      j.param[0]   = job_word(i, 1);
      j.param[1]   = job_word(i, 31);
      j.desc_valid = job_word(i, 2) [NUM_DESC-1:0];
      j.group      = GROUP_W'(1);
      j.ctx        = job_word(i, 10) [CTX_W-1:0];
      j.slot       = job_word(i, 11) [SLOT_W-1:0];
      j.fast       = job_word(i, 14) [0];
      for (int d = 0; d < 3; d++)
      j.desc[d] = {job_word(i, 4 + 2 * d) [27:0], job_word(i, 3 + 2 * d)};
      @(negedge clk);
      while (j.fast && !idle) @(negedge clk);
      for (int d = 0; d < 3; d++) begin
        if (j.desc_valid[d]) j.ticket[d] = bank_stat[j.desc[d].bank].ticket_next;
      end
      job = j;
      unit_job_valid[UNIT_CMAC0] = 1'b1;
      while (!job_ready) @(negedge clk);
      @(negedge clk);
      unit_job_valid = '0;
      start = cycle;
      while (cpl_count <= i) begin
        @(negedge clk);
        if (cycle - start > 20000) $fatal(1, "job %0d: no completion", i);
      end
      $display("[%0d] job %0d complete: status %0d result %08x %08x, %0d cycles", cycle, i,
               last_cpl.status, last_cpl.result[0], last_cpl.result[1], cycle - start);
      if (job_word(i, 30) != 0 && cycle - start > job_word(i, 30)) begin
        $error("job %0d: %0d cycles, more than %0d", i, cycle - start, job_word(i, 30));
        errors++;
      end
      if (last_cpl.status !== cpl_status_e'(job_word(
              i, 15
          ) [2:0]) || last_cpl.result[0] !== job_word(
              i, 16
          ) || last_cpl.result[1] !== job_word(
              i, 17
          )) begin
        $error("job %0d: completion %0d %08x %08x, expected %0d %08x %08x", i, last_cpl.status,
               last_cpl.result[0], last_cpl.result[1], job_word(i, 15), job_word(i, 16), job_word(
               i, 17));
        errors++;
      end
    end

    // Bank contents
    for (int b = 0; b < NUM_BANK; b++) begin
      if (!used[b]) continue;
      for (int w = 0; w < BANK_WORDS; w++) begin
        debug_access(1'b0, b, w, '0, data);
        if (data !== bank_expect[b*BANK_WORDS+w]) begin
          if (errors < 20) begin
            $error("bank %0d word %0d: %08x, expected %08x", b, w, data,
                   bank_expect[b*BANK_WORDS+w]);
          end
          errors++;
        end
      end
    end

    if (errors != 0) $error("FAIL: %0d errors in %0d cycles", errors, cycle);
    else $display("PASS: %0d jobs in %0d cycles", num_jobs, cycle);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > 2000000) $fatal(1, "watchdog: %0d cycles", cycle);
  end

endmodule
