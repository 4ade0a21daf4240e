// =============================================================================
// tb_dma.sv : ak_dma unit testbench with memory unit and AXI model
// =============================================================================

module tb_dma;
  import ak_pkg::*;
  import ak_dma_pkg::*;
  import ak_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.389ns;
  localparam longint WATCHDOG_CYCLES = 2000000;
  localparam int unsigned RELEASE_LIMIT = 64;
  localparam bit [31:0] MEM_BASE = 32'h2000_0000;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  string  test_name;

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test %s did not finish in %0d cycles", test_name, WATCHDOG_CYCLES);
      $finish;
    end
  end

  function automatic void check(bit ok, string text);
    ak_tb_log::check(ok, text);
  endfunction

  // ===========================================================================
  // Design: memory unit and DMA
  // ===========================================================================

  ak_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  strm_req_t   [ NUM_PORT-1:0]             strm_req;
  strm_rsp_t   [ NUM_PORT-1:0]             strm_rsp;
  strm_ctl_t   [ NUM_PORT-1:0]             strm_ctl;
  logic        [   BANK_W-1:0]             dma_wr_bank;
  logic        [ NUM_UNIT-1:0]             job_valid;
  logic        [ NUM_UNIT-1:0]             job_ready;
  job_t                                    job;
  own_op_t                                 own_op;
  bank_stat_t  [ NUM_BANK-1:0]             bank_stat;
  ev_post_t    [ NUM_BANK-1:0]             ev_post;
  kill_t                                   kill;
  logic                                    mem_ack;
  logic                                    dma_ack;
  cap_wr_t     [NUM_SPORT-1:0]             cap_wr;
  logic        [NUM_SPORT-1:0][CHAN_W-1:0] cap_chan;
  cap_own_t    [ NUM_CHAN-1:0]             cap_own;
  logic        [ NUM_CHAN-1:0]             chan_home;
  scalar_req_t                             ctl_req;
  scalar_rsp_t                             ctl_rsp;
  scalar_req_t                             dbg_req;
  scalar_rsp_t                             dbg_rsp;
  bus_req_t                                reg_req;
  bus_rsp_t                                reg_rsp;
  logic                                    dma_idle;
  logic                                    cpl_valid;
  cpl_t                                    cpl;
  logic                                    cpl_ready;
  abort_req_t                              dma_abort;
  logic                                    stop;
  logic                                    axi_idle;

  assign cap_wr   = '0;
  assign cap_chan = '0;
  assign cap_own  = '0;
  assign ctl_req  = '0;
  assign reg_req  = '0;

  // Only the DMA ports are driven here
  strm_req_t [NUM_DPORT-1:0] dma_req;
  strm_ctl_t [NUM_DPORT-1:0] dma_ctl;

  always_comb begin
    strm_req                            = '0;
    strm_ctl                            = '0;
    strm_req[PORT_DMA_FROM:PORT_DMA_TO] = dma_req;
    strm_ctl[PORT_DMA_FROM:PORT_DMA_TO] = dma_ctl;
  end

  logic dma_job_ready;

  always_comb begin
    job_ready           = '0;
    job_ready[UNIT_DMA] = dma_job_ready;
  end

  ak_mem u_mem (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_strm_req      (strm_req),
      .o_strm_rsp      (strm_rsp),
      .i_strm_ctl      (strm_ctl),
      .i_dma_wr_bank   (dma_wr_bank),
      .i_job_valid     (job_valid),
      .i_job_ready     (job_ready),
      .i_job           (job),
      .i_own_op        (own_op),
      .o_bank_stat     (bank_stat),
      .o_ev_post       (ev_post),
      .i_kill          (kill),
      .o_kill_ack      (mem_ack),
      .i_cap_wr        (cap_wr),
      .i_cap_chan      (cap_chan),
      .i_cap_own       (cap_own),
      .o_chan_home     (chan_home),
      .i_ctl_scalar_req(ctl_req),
      .o_ctl_scalar_rsp(ctl_rsp),
      .i_dbg_scalar_req(dbg_req),
      .o_dbg_scalar_rsp(dbg_rsp),
      .i_reg_req       (reg_req),
      .o_reg_rsp       (reg_rsp)
  );

  ak_dma u_dma (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job_valid  (job_valid[UNIT_DMA]),
      .i_job        (job),
      .o_job_ready  (dma_job_ready),
      .o_idle       (dma_idle),
      .i_bank_stat  (bank_stat),
      .o_strm_req   (dma_req),
      .i_strm_rsp   (strm_rsp[PORT_DMA_FROM:PORT_DMA_TO]),
      .o_strm_ctl   (dma_ctl),
      .o_wr_bank    (dma_wr_bank),
      .o_cpl_valid  (cpl_valid),
      .o_cpl        (cpl),
      .i_cpl_ready  (cpl_ready),
      .i_kill       (kill),
      .o_kill_ack   (dma_ack),
      .o_abort      (dma_abort),
      .i_stop       (stop),
      .o_axi_idle   (axi_idle),
      .o_axi_awvalid(axi.awvalid),
      .i_axi_awready(axi.awready),
      .o_axi_awid   (axi.awid),
      .o_axi_awaddr (axi.awaddr),
      .o_axi_awlen  (axi.awlen),
      .o_axi_awsize (axi.awsize),
      .o_axi_awburst(axi.awburst),
      .o_axi_wvalid (axi.wvalid),
      .i_axi_wready (axi.wready),
      .o_axi_wdata  (axi.wdata),
      .o_axi_wstrb  (axi.wstrb),
      .o_axi_wlast  (axi.wlast),
      .i_axi_bvalid (axi.bvalid),
      .o_axi_bready (axi.bready),
      .i_axi_bid    (axi.bid),
      .i_axi_bresp  (axi.bresp),
      .o_axi_arvalid(axi.arvalid),
      .i_axi_arready(axi.arready),
      .o_axi_arid   (axi.arid),
      .o_axi_araddr (axi.araddr),
      .o_axi_arlen  (axi.arlen),
      .o_axi_arsize (axi.arsize),
      .o_axi_arburst(axi.arburst),
      .i_axi_rvalid (axi.rvalid),
      .o_axi_rready (axi.rready),
      .i_axi_rid    (axi.rid),
      .i_axi_rdata  (axi.rdata),
      .i_axi_rresp  (axi.rresp),
      .i_axi_rlast  (axi.rlast)
  );

  ak_axi_mem sub;

  // ===========================================================================
  // Reference state, written from the unit document
  // ===========================================================================

  typedef enum int {
    D_PENDING,
    D_DONE,
    D_KILLED
  } dstate_e;

  typedef struct {
    int          ctx;
    int          group;
    int          epoch;
    int          slot;
    bit          to_bank;
    int          bank;
    int          base;
    int          words;
    int          hi;
    bit [31:0]   addr;
    bit          refused;
    bit          fault;
    int          op;
    int          dvalid;
    dstate_e     state;
    cpl_status_e status;
    logic [31:0] result0;
    logic [31:0] data[];
  } desc_t;

  desc_t           descs       [        $];
  int              pending     [  NUM_CTX] [         $];
  int              epoch       [NUM_GROUP];
  bit              aborting    [NUM_GROUP];
  bit              owned       [ NUM_BANK];
  logic     [31:0] bank_img    [ NUM_BANK] [BANK_WORDS];
  bit       [31:0] next_addr;
  int              stale_cpl;
  int              aborts_seen;
  int              kills_done;
  int              max_release;
  int              max_dma_ack;
  event            resolved;

  semaphore        issue_sem;
  semaphore        dbg_sem;
  semaphore        kill_sem;
  semaphore        dump_sem;

  function automatic int group_of(int c);
    return c + 1;
  endfunction

  // System memory word e of a descriptor
  function automatic logic [31:0] mem_word(bit [31:0] a);
    bit [127:0] beat = sub.read_beat(a);
    return beat[32*a[3:2]+:32];
  endfunction

  function automatic void mem_set_word(bit [31:0] a, logic [31:0] v);
    bit [127:0] beat = sub.read_beat(a);
    beat[32*a[3:2]+:32] = v;
    sub.mem[a[31:4]] = beat;
  endfunction

  // Fresh 16-byte aligned region, often placed across a 4 KB page edge
  function automatic bit [31:0] alloc(int words);
    bit [31:0] a;
    a = next_addr;
    if ($urandom_range(2) == 0) begin
      a = {next_addr[31:12] + 20'd1, 12'h000} - 32'(16 * $urandom_range(1, 40));
      if (a < next_addr) a = a + 32'h1000;
    end
    next_addr = a + 32'(4 * words) + 32'(16 * $urandom_range(2, 8)) + 32'd15;
    next_addr[3:0] = 4'd0;
    return a;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int last_issue;
  bit verbose;

  task automatic claim(int g, int b);
    issue_sem.get();
    @(negedge clk);
    while (bank_stat[b].ticket_full || bank_stat[b].owner_final.kind != OWN_FREE) @(negedge clk);
    own_op       = '0;
    own_op.valid = 1'b1;
    own_op.op    = BOP_CLAIM;
    own_op.bank  = BANK_W'(b);
    own_op.group = GROUP_W'(g);
    own_op.epoch = EPOCH_W'(epoch[g]);
    @(negedge clk);
    own_op = '0;
    issue_sem.put();
  endtask

  // Issue a job as the controller would, waiting for queue room and tickets
  task automatic issue(int id, bit want_fast, logic [OP_W-1:0] op, logic [NUM_DESC-1:0] dvalid);
    desc_t d = descs[id];
    job_t j;
    bit taken;
    issue_sem.get();
    j               = '0;
    j.unit          = UNIT_DMA;
    j.op            = op;
    j.ctx           = CTX_W'(d.ctx);
    j.group         = GROUP_W'(d.group);
    j.slot          = SLOT_W'(d.slot);
    j.armed         = ($urandom_range(3) != 0);
    j.deadline      = 32'(cycle) + 32'($urandom_range(5000));
    j.desc_valid    = dvalid;
    j.desc[0].dir   = d.to_bank ? DIR_WRITE : DIR_READ;
    j.desc[0].mode  = AM_LINEAR;
    j.desc[0].bank  = BANK_W'(d.bank);
    j.desc[0].lo    = '0;
    j.desc[0].hi    = WORD_AW'(d.hi);
    j.desc[0].count = COUNT_W'(d.words);
    j.desc[0].base  = WORD_AW'(d.base);
    j.param[0]      = d.addr;
    if (dvalid[1]) begin
      j.desc[1]      = j.desc[0];
      j.desc[1].bank = BANK_W'(d.bank ^ 1);
    end
    j.param[1] = $urandom();
    taken      = 1'b0;
    while (!taken) begin
      @(negedge clk);
      if (aborting[d.group]) continue;
      // A kill since the banks were claimed took them back
      if (dvalid[0] && !(bank_stat[d.bank].owner_final.kind == OWN_GROUP &&
                         bank_stat[d.bank].owner_final.id == GROUP_W'(d.group))) begin
        descs[id].state = D_KILLED;
        break;
      end
      if (dvalid[0] && bank_stat[d.bank].ticket_full) continue;
      if (dvalid[1] && bank_stat[d.bank^1].ticket_full) continue;
      j.epoch = EPOCH_W'(epoch[d.group]);
      j.ticket[0] = bank_stat[d.bank].ticket_next;
      j.ticket[1] = bank_stat[d.bank^1].ticket_next;
      j.fast      = want_fast && dma_idle && (cycle - last_issue > 3) &&
                    (!dvalid[0] || (bank_stat[d.bank].quiet &&
                                    bank_stat[d.bank].owner_final.kind == OWN_GROUP &&
                                    bank_stat[d.bank].owner_final.id == GROUP_W'(d.group)));
      job = j;
      job_valid[UNIT_DMA] = 1'b1;
      @(posedge clk);
      taken = dma_job_ready;
      // The controller never issues in the first cycle of a kill of the
      // group, and the unit discards such a job
      if (taken && kill.valid && kill.groups[d.group]) begin
        descs[id].state = D_KILLED;
        @(negedge clk);
        job_valid = '0;
        break;
      end
      if (taken) begin
        if (verbose)
          ak_tb_log::info($sformatf(
                          "issue %0d ctx %0d %s bank %0d base %0d words %0d hi %0d addr %08h fast %0d",
                          id,
                          d.ctx,
                          d.to_bank ? "to" : "from",
                          d.bank,
                          d.base,
                          d.words,
                          d.hi,
                          d.addr,
                          j.fast
                          ));
        descs[id].epoch  = epoch[d.group];
        descs[id].op     = int'(op);
        descs[id].dvalid = int'(dvalid);
        pending[d.ctx].push_back(id);
        last_issue = int'(cycle);
      end
      @(negedge clk);
      job_valid = '0;
    end
    issue_sem.put();
  endtask

  task automatic dbg_access(int b, int a, bit wr, logic [31:0] wdata, output logic [31:0] rdata);
    int n;
    dbg_sem.get();
    @(negedge clk);
    dbg_req        = '0;
    dbg_req.valid  = 1'b1;
    dbg_req.write  = wr;
    dbg_req.strobe = 4'hF;
    dbg_req.bank   = BANK_W'(b);
    dbg_req.word   = WORD_AW'(a);
    dbg_req.wdata  = wdata;
    dbg_req.debug  = 1'b1;
    #1;
    n = 0;
    while (!dbg_rsp.ready && n < 1000) begin
      @(negedge clk);
      #1;
      n++;
    end
    @(negedge clk);
    dbg_req = '0;
    n = 0;
    while (!dbg_rsp.rvalid && n < 1000) begin
      @(negedge clk);
      n++;
    end
    check(dbg_rsp.rvalid, "debug access got no response");
    rdata = dbg_rsp.rdata;
    dbg_sem.put();
  endtask

  // ===========================================================================
  // Completions, abort requests and the scheduler's abort sequence
  // ===========================================================================

  int cpl_ready_pct = 70;

  always @(negedge clk) cpl_ready <= ($urandom_range(99) < cpl_ready_pct);

  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) handle_cpl(cpl);
    if (rst_n && dma_abort.valid) handle_abort(dma_abort);
  end

  function automatic void handle_cpl(cpl_t r);
    int id;
    check(r.unit === UNIT_DMA, "completion names another unit");
    if (32'(r.epoch) !== epoch[r.group] || aborting[r.group]) begin
      stale_cpl++;
      return;
    end
    if (pending[r.ctx].size() == 0) begin
      ak_tb_log::error($sformatf("completion for context %0d with nothing pending", r.ctx));
      return;
    end
    id = pending[r.ctx].pop_front();
    if (verbose) ak_tb_log::info($sformatf("complete %0d %s", id, r.status.name()));
    check(32'(r.slot) === descs[id].slot, $sformatf(
          "descriptor %0d completed into slot %0d", id, r.slot));
    descs[id].state   = D_DONE;
    descs[id].status  = r.status;
    descs[id].result0 = r.result[0];
    check(r.result[1] === '0, "result word 1 not zero");
    ->resolved;
    if (r.status === CST_BOUNDS)
      fork
        kill_groups(32'd1 << r.group);
      join_none
  endfunction

  function automatic void handle_abort(abort_req_t a);
    aborts_seen++;
    check(a.cause === AC_DMA, "abort request cause is not DMA");
    if (32'(a.epoch) === epoch[a.group] && !aborting[a.group]) begin
      fork
        kill_groups(32'd1 << a.group);
      join_none
    end
  endfunction

  // One abort sequence at a time, as the scheduler runs them
  task automatic kill_groups(bit [NUM_GROUP-1:0] groups);
    int start;
    int dma_cycles;
    kill_sem.get();
    @(negedge clk);
    groups = groups & ~aborting_mask();
    for (int g = 0; g < NUM_GROUP; g++) begin
      if (groups[g] && !aborting[g]) begin
        aborting[g] = 1'b1;
        epoch[g]    = (epoch[g] + 1) % (1 << EPOCH_W);
        for (int c = 0; c < NUM_CTX; c++) begin
          if (group_of(c) == g) begin
            while (pending[c].size() != 0) begin
              int id = pending[c].pop_front();
              descs[id].state = D_KILLED;
            end
          end
        end
        for (int b = 0; b < NUM_BANK; b++) begin
          if (b / 2 + 1 == g) owned[b] = 1'b0;
        end
      end
    end
    if (groups == '0) begin
      kill_sem.put();
      return;
    end
    kill.valid  = 1'b1;
    kill.groups = groups;
    if (verbose) ak_tb_log::info($sformatf("kill %08h", groups));
    ->resolved;
    start      = int'(cycle);
    dma_cycles = -1;
    do begin
      @(posedge clk);
      if (dma_ack && dma_cycles < 0) dma_cycles = int'(cycle) - start;
    end while (!(dma_ack && mem_ack));
    if (int'(cycle) - start > max_release) max_release = int'(cycle) - start;
    if (dma_cycles > max_dma_ack) max_dma_ack = dma_cycles;
    check(int'(cycle) - start <= RELEASE_LIMIT, $sformatf(
          "kill released after %0d cycles", int'(cycle) - start));
    @(negedge clk);
    kill = '0;
    @(negedge clk);
    @(negedge clk);
    for (int g = 0; g < NUM_GROUP; g++) if (groups[g]) aborting[g] = 1'b0;
    kills_done++;
    kill_sem.put();
  endtask

  function automatic bit [NUM_GROUP-1:0] aborting_mask();
    bit [NUM_GROUP-1:0] m;
    for (int g = 0; g < NUM_GROUP; g++) m[g] = aborting[g];
    return m;
  endfunction

  // Read beats of one ID that follow a beat of another ID whose burst is not
  // finished, so interleaving is seen to happen
  int         interleaved = 0;
  logic [3:0] r_last_id;
  bit         r_open = 1'b0;

  always @(posedge clk) begin
    if (rst_n && axi.rvalid && axi.rready) begin
      if (r_open && axi.rid != r_last_id) interleaved++;
      r_last_id <= axi.rid;
      r_open    <= !axi.rlast;
    end
  end

  // ===========================================================================
  // Rank of competing heads (unit document section 4.2)
  // ===========================================================================

  typedef struct packed {
    logic        armed;
    logic [31:0] deadline;
  } rank_t;

  rank_t [NUM_CTX-1:0] rank_prev;
  int                  rank_checks = 0;

  function automatic bit ranks_before(rank_t a, int ca, rank_t b, int cb);
    int diff;
    if (a.armed && !b.armed) return 1'b1;
    if (!a.armed && b.armed) return 1'b0;
    if (a.armed) begin
      diff = int'(a.deadline - b.deadline);
      if (diff < 0 && a.deadline - b.deadline != 32'h8000_0000) return 1'b1;
      if (diff > 0) return 1'b0;
    end
    return ca < cb;
  endfunction

  // A grant among several requests goes to the head that ranks first, when
  // the heads were the same in the cycle before
  task automatic check_rank(logic [NUM_CTX-1:0] req, logic [NUM_CTX-1:0] grant, string what);
    rank_t [NUM_CTX-1:0] now_rank;
    bit stable;
    int winner;
    if ($countones(req) < 2 || grant == '0) return;
    stable = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      now_rank[c].armed    = u_dma.head[c].armed;
      now_rank[c].deadline = u_dma.head[c].deadline;
      if (req[c] && now_rank[c] != rank_prev[c]) stable = 1'b0;
    end
    if (!stable) return;
    winner = -1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (req[c] && (winner < 0 || ranks_before(now_rank[c], c, now_rank[winner], winner)))
        winner = c;
    end
    // Deadlines more than half the time wrap apart can rank in a circle
    for (int c = 0; c < NUM_CTX; c++) begin
      if (req[c] && c != winner && ranks_before(now_rank[c], c, now_rank[winner], winner)) return;
    end
    rank_checks++;
    check(grant[winner], $sformatf(
          "%s granted %b of requests %b, rank gives context %0d", what, grant, req, winner));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_rank(u_dma.ar_req & {NUM_CTX{u_dma.u_arb.ar_ok}}, u_dma.ar_grant, "AR");
      check_rank(
          u_dma.load_req & ~u_dma.u_arb.to_bank &
                 {NUM_CTX{!u_dma.u_arb.owner_valid_r && u_dma.u_arb.drop_from == '0}},
          u_dma.u_arb.load_from, "from-bank port");
      check_rank(u_dma.load_req & u_dma.u_arb.to_bank & {NUM_CTX{u_dma.u_arb.drop_to == '0}},
                 u_dma.u_arb.load_to, "to-bank load");
      for (int c = 0; c < NUM_CTX; c++) begin
        rank_prev[c].armed    <= u_dma.head[c].armed;
        rank_prev[c].deadline <= u_dma.head[c].deadline;
      end
    end
  end

  // ===========================================================================
  // Descriptor checks
  // ===========================================================================

  int err_pct = 0;
  bit injected = 1'b0;

  // Record of a completed descriptor for the reference model cross-check
  int dump_fd = 0;

  task automatic dump_desc(int id);
    desc_t d = descs[id];
    logic [31:0] v;
    string block;
    if (dump_fd == 0 || d.state != D_DONE) return;
    // Threads of other contexts write too, so the block goes out in one piece
    block = $sformatf(
        "D %0d %0d %0d %0d %0d %0d %08h %0d %0d %0d %0d\nS",
        id,
        d.to_bank,
        d.bank,
        d.base,
        d.words,
        d.hi,
        d.addr,
        d.op,
        d.dvalid,
        int'(d.status),
        d.result0
    );
    for (int e = 0; e < d.words; e++) begin
      block = {block, $sformatf(" %08h", d.to_bank ? mem_word(d.addr + 32'(4 * e)) : d.data[e])};
    end
    if (d.status === CST_DONE) begin
      block = {block, "\nR"};
      if (d.to_bank) begin
        for (int e = 0; e < d.words; e++) begin
          dbg_access(d.bank, d.base + e, 1'b0, '0, v);
          block = {block, $sformatf(" %08h", v)};
        end
      end else begin
        for (int e = -4; e < d.words + 4; e++)
        block = {block, $sformatf(" %08h", mem_word(d.addr + 32'(4 * e)))};
      end
    end
    $fdisplay(dump_fd, "%s", block);
  endtask

  task automatic check_desc(int id);
    desc_t d = descs[id];
    logic [31:0] v;
    if (d.state != D_DONE) return;
    // One record at a time, taken before the call. Verilator keeps the
    // string of dump_desc in storage that every calling thread shares, and
    // clears it on entry, so two contexts dumping at once overwrote each
    // other's record.
    dump_sem.get();
    dump_desc(id);
    dump_sem.put();
    if (d.refused) begin
      check(d.status === CST_ERROR, $sformatf(
            "refused descriptor %0d completed with %s", id, d.status.name()));
      return;
    end
    if (d.status === CST_ABORTED) begin
      check(err_pct > 0 || injected || d.fault, $sformatf(
            "descriptor %0d aborted with no error injected", id));
      return;
    end
    if (d.fault) begin
      check(d.status === CST_BOUNDS, $sformatf(
            "descriptor %0d past its window completed with %s", id, d.status.name()));
      return;
    end
    check(d.status === CST_DONE, $sformatf("descriptor %0d completed with %s", id, d.status.name()));
    if (d.status !== CST_DONE) return;
    check(d.result0 === 32'(d.words), $sformatf(
          "descriptor %0d result %0d, expected %0d", id, d.result0, d.words));
    for (int e = 0; e < d.words; e++) begin
      if (d.to_bank) begin
        dbg_access(d.bank, d.base + e, 1'b0, '0, v);
        check(v === mem_word(d.addr + 32'(4 * e)), $sformatf(
              "descriptor %0d to bank %0d word %0d: %08h, memory %08h",
              id,
              d.bank,
              d.base + e,
              v,
              mem_word(
                  d.addr + 32'(4 * e)
              )
              ));
      end else begin
        check(mem_word(d.addr + 32'(4 * e)) === d.data[e], $sformatf(
              "descriptor %0d from bank %0d word %0d: memory %08h, bank %08h",
              id,
              d.bank,
              d.base + e,
              mem_word(
                  d.addr + 32'(4 * e)
              ),
              d.data[e]
              ));
      end
    end
    // Bytes after the last word of the last beat are never written
    if (!d.to_bank) begin
      for (int e = d.words; e % 4 != 0; e++) begin
        check(mem_word(d.addr + 32'(4 * e)) === ~32'(d.addr + 32'(4 * e)), $sformatf(
              "descriptor %0d wrote past its last word", id));
      end
    end
  endtask

  // Bursts of one ID are the bursts of its descriptors in order, each cut
  // short where the descriptor stopped early
  task automatic check_bursts(input axi_burst_t log[$], input bit reads);
    axi_burst_t per_id[NUM_CTX][$];
    foreach (log[n]) per_id[log[n].id].push_back(log[n]);
    for (int c = 0; c < NUM_CTX; c++) begin
      foreach (descs[id]) begin
        desc_t d = descs[id];
        bit [31:0] a;
        int left;
        bit full;
        if (d.ctx != c || d.to_bank != reads || d.refused) continue;
        full = (d.state == D_DONE) && (d.status === CST_DONE);
        a    = d.addr;
        left = (d.words + 3) / 4;
        while (left > 0) begin
          int len = 16;
          if (left < len) len = left;
          if (256 - int'(a[11:4]) < len) len = 256 - int'(a[11:4]);
          if (per_id[c].size() != 0 && per_id[c][0].addr == a && int'(per_id[c][0].len) == len - 1)
          begin
            void'(per_id[c].pop_front());
          end else begin
            check(!full, $sformatf("descriptor %0d: burst at %08h of %0d beats missing", id, a, len
                  ));
            break;
          end
          a    = a + 32'(16 * len);
          left = left - len;
        end
      end
      check(per_id[c].size() == 0, $sformatf(
            "%0d %s bursts on ID %0d belong to no descriptor",
            per_id[c].size(),
            reads ? "read" : "write",
            c
            ));
    end
  endtask

  // ===========================================================================
  // Context traffic
  // ===========================================================================

  int max_words = 256;
  int fault_pct = 0;
  int fast_pct = 20;

  function automatic int bursts_of(int id);
    bit [31:0] a = descs[id].addr;
    int left = (descs[id].words + 3) / 4;
    int n = 0;
    while (left > 0) begin
      int len = 16;
      if (left < len) len = left;
      if (256 - int'(a[11:4]) < len) len = 256 - int'(a[11:4]);
      a = a + 32'(16 * len);
      left = left - len;
      n++;
    end
    return n;
  endfunction

  function automatic int new_desc(int c, int bank, bit to_bank, int words);
    desc_t d;
    d.ctx     = c;
    d.group   = group_of(c);
    d.epoch   = 0;
    d.slot    = $urandom_range(3);
    d.to_bank = to_bank;
    d.bank    = bank;
    d.words   = words;
    d.base    = $urandom_range(BANK_WORDS - words);
    d.hi      = BANK_WORDS - 1;
    d.fault   = 1'b0;
    if (fault_pct > 0 && $urandom_range(99) < fault_pct && words > 1) begin
      d.hi    = d.base + $urandom_range(words - 2);
      d.fault = 1'b1;
    end
    d.addr    = alloc(words);
    d.refused = 1'b0;
    d.state   = D_PENDING;
    d.status  = CST_DONE;
    d.data    = new[words];
    descs.push_back(d);
    return descs.size() - 1;
  endfunction

  task automatic prepare(int id);
    logic [31:0] dummy;
    desc_t d = descs[id];
    // Bytes around the region hold their address inverted
    for (int e = -4; e < d.words + 4; e++) begin
      mem_set_word(d.addr + 32'(4 * e), ~32'(d.addr + 32'(4 * e)));
    end
    if (d.to_bank) begin
      for (int e = 0; e < d.words; e++) mem_set_word(d.addr + 32'(4 * e), $urandom());
    end else begin
      for (int e = 0; e < d.words; e++) begin
        descs[id].data[e] = $urandom();
        dbg_access(d.bank, d.base + e, 1'b1, descs[id].data[e], dummy);
      end
    end
  endtask

  task automatic ensure_banks(int c);
    for (int k = 0; k < 2; k++) begin
      if (!owned[2*c+k]) begin
        claim(group_of(c), 2 * c + k);
        owned[2*c+k] = 1'b1;
      end
    end
  endtask

  task automatic wait_front(int c, int limit);
    while (pending[c].size() > limit) @(resolved);
  endtask

  task automatic ctx_run(int c, int count);
    int ids[$];
    for (int i = 0; i < count; i++) begin
      int id;
      int words;
      bit to_bank;
      wait_front(c, 1);
      while (aborting[group_of(c)]) @(negedge clk);
      // The descriptor two back used the same bank, so check it first
      if (ids.size() >= 2) check_desc(ids[ids.size()-2]);
      ensure_banks(c);
      words   = ($urandom_range(9) == 0) ? $urandom_range(max_words, 1) : $urandom_range(64, 1);
      to_bank = $urandom_range(1);
      id      = new_desc(c, 2 * c + (i % 2), to_bank, words);
      prepare(id);
      issue(id, $urandom_range(99) < fast_pct, DMA_OP_MOVE, 4'b0001);
      ids.push_back(id);
    end
    wait_front(c, 0);
    foreach (ids[k]) if (k >= ids.size() - 2) check_desc(ids[k]);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // With at_edge the reset is driven just after the rising edge, as a reset
  // flop drives it, instead of at the falling edge
  task automatic reset_all(int cycles, bit at_edge = 1'b0);
    @(negedge clk);
    kill      = '0;
    job_valid = '0;
    own_op    = '0;
    dbg_req   = '0;
    stop      = 1'b0;
    if (at_edge) begin
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (cycles) @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
    end else begin
      rst_n = 1'b0;
      repeat (cycles) @(negedge clk);
    end
    for (int g = 0; g < NUM_GROUP; g++) begin
      epoch[g]    = 0;
      aborting[g] = 1'b0;
    end
    for (int b = 0; b < NUM_BANK; b++) owned[b] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) pending[c].delete();
    foreach (descs[id]) if (descs[id].state == D_PENDING) descs[id].state = D_KILLED;
    issue_sem = new(1);
    dbg_sem   = new(1);
    kill_sem  = new(1);
    dump_sem  = new(1);
    rst_n     = 1'b1;
  endtask

  // Context threads are ended by handle, because disabling the block that
  // called traffic does not end them in every simulator
  process traffic_threads[$];

  task automatic traffic(int per_ctx, int contexts);
    fork
      begin : g_threads
        for (int c = 0; c < contexts; c++) begin
          automatic int cc = c;
          fork
            begin
              traffic_threads.push_back(process::self());
              ctx_run(cc, per_ctx);
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  task automatic end_traffic();
    foreach (traffic_threads[t]) traffic_threads[t].kill();
    traffic_threads.delete();
  endtask

  task automatic test_random();
    traffic(int'($urandom_range(12, 8)), NUM_CTX);
  endtask

  // A bad configuration completes with CST_ERROR at once, and the next job of
  // another group runs as usual
  task automatic test_refused();
    int id;
    int good;
    logic [OP_W-1:0] ops[5];
    logic [NUM_DESC-1:0] dv[5];
    bit [31:0] addrs[5];
    ops = '{7'h01, 7'h00, 7'h00, 7'h00, 7'h00};
    dv  = '{4'b0001, 4'b0000, 4'b0011, 4'b0001, 4'b0001};
    for (int k = 0; k < 5; k++) begin
      ensure_banks(0);
      ensure_banks(1);
      id = new_desc(0, 0, $urandom_range(1), 16);
      descs[id].refused = 1'b1;
      if (k == 3) descs[id].addr = descs[id].addr + 32'h4;
      if (k == 4) descs[id].addr = 32'hFFFF_FFD0;
      issue(id, 1'b0, ops[k], dv[k]);
      good = new_desc(1, 2, $urandom_range(1), 64);
      prepare(good);
      issue(good, 1'b0, DMA_OP_MOVE, 4'b0001);
      wait_front(0, 0);
      wait_front(1, 0);
      check_desc(id);
      check_desc(good);
    end
  endtask

  // Eight reads of one context in flight when its group is killed, while
  // another context moves data
  task automatic test_abort_inflight();
    int a;
    int b;
    int before_reads;
    int start;
    int other_beats;
    sub.latency_min = 40;
    sub.latency_max = 60;
    ensure_banks(0);
    ensure_banks(1);
    a = new_desc(0, 0, 1'b1, 1024);
    prepare(a);
    b = new_desc(1, 2, 1'b1, 1024);
    prepare(b);
    sub.hold_ids = 16'h0001;
    issue(a, 1'b0, DMA_OP_MOVE, 4'b0001);
    while (sub.reads_open() < 8) @(negedge clk);
    issue(b, 1'b0, DMA_OP_MOVE, 4'b0001);
    repeat (20) @(negedge clk);
    check(sub.reads_open() >= 8, $sformatf("%0d reads in flight before the kill", sub.reads_open()
          ));
    before_reads = int'(sub.reads);
    start = int'(cycle);
    kill_groups(32'd1 << group_of(0));
    check(max_release <= RELEASE_LIMIT, "release above the limit");
    ak_tb_log::info($sformatf(
                    "kill with %0d reads in flight: DMA acknowledge %0d cycles, release %0d cycles",
                    8,
                    max_dma_ack,
                    max_release
                    ));
    repeat (64 - (int'(cycle) - start)) @(negedge clk);
    other_beats = int'(sub.reads) - before_reads;
    check(other_beats > 0, "other context issued no read within 64 cycles of the kill");
    ak_tb_log::info(
        $sformatf("other context issued %0d bursts in the 64 cycles after the kill", other_beats));
    sub.hold_ids = '0;
    wait_front(1, 0);
    check_desc(b);
    // The restarted context's new reads are not fed the owed beats
    ensure_banks(0);
    a = new_desc(0, 0, 1'b1, 256);
    prepare(a);
    issue(a, 1'b0, DMA_OP_MOVE, 4'b0001);
    wait_front(0, 0);
    check_desc(a);
    check(descs[a].status === CST_DONE, "restarted context's read did not complete");
  endtask

  // A write response owed to an aborted burst, with an error, arrives after
  // the restarted context's new write on the same ID
  task automatic test_late_response();
    int a;
    int n;
    int old_bursts;
    ensure_banks(2);
    a = new_desc(2, 4, 1'b0, 128);
    prepare(a);
    sub.hold_ids    = 16'h0004;
    sub.error_aw_at = 0;
    injected        = 1'b1;
    issue(a, 1'b0, DMA_OP_MOVE, 4'b0001);
    old_bursts = bursts_of(a);
    while (int'(sub.writes) < old_bursts) @(negedge clk);
    repeat (30) @(negedge clk);
    check(pending[2].size() == 1, "write completed with its responses held");
    n = aborts_seen;
    kill_groups(32'd1 << group_of(2));
    ensure_banks(2);
    a = new_desc(2, 5, 1'b0, 64);
    prepare(a);
    issue(a, 1'b0, DMA_OP_MOVE, 4'b0001);
    while (int'(sub.writes) < old_bursts + bursts_of(a)) @(negedge clk);
    repeat (40) @(negedge clk);
    check(pending[2].size() == 1, "new write completed before the held responses");
    sub.hold_ids = '0;
    wait_front(2, 0);
    check_desc(a);
    check(descs[a].status === CST_DONE, "new write did not complete");
    check(aborts_seen == n, "an owed error response requested an abort");
  endtask

  // Error on the first of eight bursts: only that group is aborted
  task automatic test_error_first();
    int a;
    int b;
    sub.latency_min = 20;
    sub.latency_max = 40;
    ensure_banks(3);
    ensure_banks(4);
    a = new_desc(3, 6, 1'b1, 512);
    prepare(a);
    b = new_desc(4, 8, 1'b1, 512);
    prepare(b);
    sub.error_ar_at = 0;
    injected        = 1'b1;
    issue(a, 1'b0, DMA_OP_MOVE, 4'b0001);
    issue(b, 1'b0, DMA_OP_MOVE, 4'b0001);
    wait_front(4, 0);
    wait (kills_done > 0);
    check(aborts_seen == 1, $sformatf("%0d abort requests, expected 1", aborts_seen));
    check(descs[a].state == D_KILLED || descs[a].status === CST_ABORTED,
          "descriptor with the error response was not aborted");
    check_desc(b);
    check(descs[b].status === CST_DONE, "other context's transfer did not complete");
    ensure_banks(3);
    a = new_desc(3, 6, 1'b1, 512);
    prepare(a);
    issue(a, 1'b0, DMA_OP_MOVE, 4'b0001);
    wait_front(3, 0);
    check_desc(a);
    check(descs[a].status === CST_DONE, "restarted transfer did not complete");
  endtask

  // Random kills while every context moves data
  task automatic test_kills();
    fork
      traffic(8, NUM_CTX);
      begin
        repeat (12) begin
          repeat ($urandom_range(900, 200)) @(negedge clk);
          kill_groups(32'd1 << group_of($urandom_range(NUM_CTX - 1)));
        end
      end
    join
  endtask

  // Reset with bursts in flight, then a job in the first cycle after reset
  // The reset lasts +reset_cycles edges (three by default), driven at the
  // rising edge with +reset_at_edge
  task automatic test_reset();
    int id;
    int unsigned reset_cycles;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    fork
      begin : g_traffic
        traffic(40, NUM_CTX);
      end
      begin
        int waited = 0;
        repeat ($urandom_range(1500, 600)) @(negedge clk);
        // Responses held and the subordinate slowed, so that reads stay
        // outstanding while a write burst is half sent
        sub.hold_ids  = '1;
        sub.ready_pct = 20;
        while (!(sub.reads_open() != 0 && sub.aw_queue.size() != 0 && sub.aw_queue[0].beat != 0) &&
               waited < 8000) begin
          @(negedge clk);
          waited++;
        end
        while (sub.reads_open() + sub.writes_open() < 3) @(negedge clk);
      end
    join_any
    end_traffic();
    disable g_traffic;
    check(sub.reads_open() + sub.writes_open() > 0, "no burst in flight at the reset");
    if (sub.aw_queue.size() != 0)
      ak_tb_log::info($sformatf(
                      "write burst at beat %0d of %0d at the reset",
                      sub.aw_queue[0].beat,
                      sub.aw_queue[0].len + 1
                      ));
    ak_tb_log::info(
        $sformatf("reset with %0d reads and %0d writes open", sub.reads_open(), sub.writes_open()));
    reset_all(reset_cycles, $test$plusargs("reset_at_edge"));
    sub.ready_pct = 70;
    first_cycle_job();
  endtask

  // Stop, wait for idle, reset the unit alone, then a job in the first cycle
  task automatic test_quiesce();
    fork
      begin : g_traffic
        traffic(40, NUM_CTX);
      end
      begin
        repeat ($urandom_range(1500, 600)) @(negedge clk);
        while (sub.reads_open() + sub.writes_open() < 3) @(negedge clk);
      end
    join_any
    ak_tb_log::info(
        $sformatf("stop with %0d reads and %0d writes open", sub.reads_open(), sub.writes_open()));
    @(negedge clk);
    stop = 1'b1;
    while (!axi_idle) @(negedge clk);
    repeat (20) @(negedge clk);
    check(!axi.arvalid && !axi.awvalid && !axi.wvalid, "AXI offered a transfer while stopped");
    check(sub.reads_open() == 0 && sub.writes_open() == 0, $sformatf(
          "subordinate still has %0d reads and %0d writes after idle",
          sub.reads_open(),
          sub.writes_open()
          ));
    end_traffic();
    disable g_traffic;
    reset_all(3);
    first_cycle_job();
  endtask

  task automatic first_cycle_job();
    int   id;
    job_t j;
    // A refused job with no bank offered in the first cycle after reset
    id = new_desc(7, 14, 1'b1, 4);
    descs[id].refused = 1'b1;
    j = '0;
    j.unit = UNIT_DMA;
    j.ctx = 3'd7;
    j.group = GROUP_W'(group_of(7));
    j.slot = SLOT_W'(descs[id].slot);
    // Offered in the first cycle after reset, taken in the cycle after
    job = j;
    job_valid[UNIT_DMA] = 1'b1;
    do @(posedge clk); while (!dma_job_ready);
    pending[7].push_back(id);
    @(negedge clk);
    job_valid = '0;
    wait_front(7, 0);
    check_desc(id);
    // Then a full transfer each way
    ctx_run(7, 2);
  endtask

  // Every context competes for the read slots and for the from-bank port,
  // with random deadlines, and the rank check above follows each grant
  task automatic test_rank();
    int ids[NUM_CTX];
    sub.latency_min = 30;
    sub.latency_max = 60;
    for (int round = 0; round < 3; round++) begin
      for (int dir = 0; dir < 2; dir++) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          ensure_banks(c);
          ids[c] = new_desc(c, 2 * c + dir, dir == 0, dir == 0 ? 512 : 48);
          prepare(ids[c]);
        end
        fork
          begin
            for (int c = 0; c < NUM_CTX; c++) begin
              automatic int cc = c;
              fork
                issue(ids[cc], 1'b0, DMA_OP_MOVE, 4'b0001);
              join_none
            end
            wait fork;
          end
        join
        for (int c = 0; c < NUM_CTX; c++) wait_front(c, 0);
        for (int c = 0; c < NUM_CTX; c++) check_desc(ids[c]);
      end
    end
    check(rank_checks > 20, $sformatf("only %0d grants among competing heads", rank_checks));
  endtask

  // A kill at every cycle of a descriptor's life, from its issue to past its
  // completion, with timing made repeatable by an always-ready subordinate
  task automatic test_kill_sweep();
    int id;
    longint t0;
    int span;
    sub.ready_pct   = 100;
    sub.start_pct   = 100;
    sub.latency_min = 3;
    sub.latency_max = 3;
    cpl_ready_pct   = 100;
    for (int dir = 0; dir < 2; dir++) begin
      // Length of an undisturbed run
      ensure_banks(2);
      id = new_desc(2, 4, dir == 0, 24);
      prepare(id);
      t0 = cycle;
      issue(id, 1'b0, DMA_OP_MOVE, 4'b0001);
      wait_front(2, 0);
      span = int'(cycle - t0);
      check_desc(id);
      ak_tb_log::info($sformatf(
                      "%s descriptor of 24 words: %0d cycles from issue to completion",
                      dir == 0 ? "to-bank" : "from-bank",
                      span
                      ));
      for (int d = 0; d <= span + 4; d++) begin
        ensure_banks(2);
        id = new_desc(2, 4, dir == 0, 24);
        prepare(id);
        fork
          issue(id, 1'b0, DMA_OP_MOVE, 4'b0001);
          begin
            while (pending[2].size() == 0) @(posedge clk);
            repeat (d) @(negedge clk);
            kill_groups(32'd1 << group_of(2));
          end
        join
        wait_front(2, 0);
        check_desc(id);
        // A second descriptor on the same ID after the owed counts
        ensure_banks(2);
        id = new_desc(2, 5, dir != 0, 16);
        prepare(id);
        issue(id, 1'b0, DMA_OP_MOVE, 4'b0001);
        wait_front(2, 0);
        check_desc(id);
        check(descs[id].state == D_DONE && descs[id].status === CST_DONE, $sformatf(
              "descriptor after a kill at cycle %0d did not complete", d));
      end
    end
  endtask

  // Loads and drops on the DMA ports, for the kill of eight loaded heads
  int port_loads = 0;
  int port_drops = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_DPORT; p++) begin
        if (dma_ctl[p].load) port_loads++;
        if (dma_ctl[p].drop) port_drops++;
      end
    end
  end

  // A fast descriptor killed in each of the four cycles after its issue.
  // ak_mem has loaded its port by then, so exactly one drop is owed and the
  // kill must still complete in bound. The controller never issues in the
  // first kill cycle itself.
  task automatic test_kill_fast();
    int id;
    int loads_before;
    int drops_before;
    sub.ready_pct   = 100;
    sub.start_pct   = 100;
    sub.latency_min = 3;
    sub.latency_max = 3;
    cpl_ready_pct   = 100;
    for (int dir = 0; dir < 2; dir++) begin
      for (int offset = 1; offset <= 4; offset++) begin
        ensure_banks(2);
        id = new_desc(2, 4, dir == 0, 32);
        prepare(id);
        repeat (8) @(negedge clk);
        loads_before = port_loads;
        max_dma_ack  = 0;
        max_release  = 0;
        fork
          issue(id, 1'b1, DMA_OP_MOVE, 4'b0001);
          begin
            // Issue cycle, seen once the driver has set the job
            do begin
              @(negedge clk);
              #1;
            end while (!job_valid[UNIT_DMA]);
            check(job.fast === 1'b1, $sformatf(
                  "%s job for the kill at issue + %0d did not take the fast start",
                  dir == 0 ? "to-bank" : "from-bank",
                  offset
                  ));
            repeat (offset - 1) @(negedge clk);
            drops_before = port_drops;
            kill_groups(32'd1 << group_of(2));
          end
        join
        wait_front(2, 0);
        check(descs[id].state == D_KILLED, $sformatf(
              "fast descriptor killed at issue + %0d completed", offset));
        check(port_loads == loads_before, $sformatf(
              "the DMA sent %0d loads for a fast descriptor", port_loads - loads_before));
        check(port_drops - drops_before == 1, $sformatf(
              "%0d drops for a fast descriptor killed at issue + %0d",
              port_drops - drops_before,
              offset
              ));
        check(max_dma_ack <= KILL_UNIT_MAX, $sformatf(
              "DMA acknowledge after %0d cycles for the kill at issue + %0d, bound %0d",
              max_dma_ack,
              offset,
              KILL_UNIT_MAX
              ));
        ak_tb_log::info($sformatf(
                        "%s fast descriptor killed at issue + %0d: %0d drops, DMA acknowledge %0d cycles, release %0d cycles",
                        dir == 0 ? "to-bank" : "from-bank",
                        offset,
                        port_drops - drops_before,
                        max_dma_ack,
                        max_release
                        ));

        // The banks come home and serve a new transfer on the same ID
        ensure_banks(2);
        id = new_desc(2, 4, dir != 0, 16);
        prepare(id);
        issue(id, 1'b0, DMA_OP_MOVE, 4'b0001);
        wait_front(2, 0);
        check_desc(id);
        check(descs[id].state == D_DONE && descs[id].status === CST_DONE, $sformatf(
              "descriptor after the kill at issue + %0d did not complete", offset));
      end
    end
  endtask

  // Every context's head holds a port when all their groups are killed at
  // once: first eight to-bank heads on one port, then seven and the from-bank
  // head. The acknowledge must come within KILL_UNIT_MAX cycles.
  task automatic test_kill_eight();
    int ids[NUM_CTX];
    int loads_before;
    int drops_before;
    bit [NUM_GROUP-1:0] all_groups;
    sub.latency_min = 40;
    sub.latency_max = 60;
    all_groups = '0;
    for (int c = 0; c < NUM_CTX; c++) all_groups[group_of(c)] = 1'b1;
    for (int round = 0; round < 2; round++) begin
      loads_before = port_loads;
      for (int c = 0; c < NUM_CTX; c++) begin
        ensure_banks(c);
        ids[c] = new_desc(c, 2 * c, !(round == 1 && c == 0), 512);
        prepare(ids[c]);
        issue(ids[c], 1'b0, DMA_OP_MOVE, 4'b0001);
      end
      while (port_loads - loads_before < NUM_CTX) @(negedge clk);
      repeat (4) @(negedge clk);
      drops_before = port_drops;
      max_dma_ack  = 0;
      kill_groups(all_groups);
      check(port_drops - drops_before == NUM_CTX, $sformatf(
            "%0d drops for %0d loaded heads", port_drops - drops_before, NUM_CTX));
      check(max_dma_ack <= KILL_UNIT_MAX, $sformatf(
            "DMA acknowledge after %0d cycles with eight loaded heads, bound %0d",
            max_dma_ack,
            KILL_UNIT_MAX
            ));
      ak_tb_log::info($sformatf(
                      "kill of eight loaded heads (%0d from-bank): DMA acknowledge %0d cycles",
                      round,
                      max_dma_ack
                      ));
      // Every context moves data again after its owed beats
      for (int c = 0; c < NUM_CTX; c++) begin
        ensure_banks(c);
        ids[c] = new_desc(c, 2 * c + 1, c % 2 == 0, 32);
        prepare(ids[c]);
        issue(ids[c], 1'b0, DMA_OP_MOVE, 4'b0001);
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        wait_front(c, 0);
        check_desc(ids[c]);
        check(descs[ids[c]].status === CST_DONE, $sformatf(
              "context %0d did not complete after the kill", c));
      end
    end
  endtask

  // Throughput of one read and one write of 1,024 words with a subordinate
  // that is always ready
  task automatic test_rate();
    int a;
    int b;
    longint t0;
    longint t1;
    int beats;
    sub.ready_pct   = 100;
    sub.start_pct   = 100;
    sub.latency_min = 4;
    sub.latency_max = 4;
    cpl_ready_pct   = 100;
    ensure_banks(0);
    ensure_banks(1);
    a = new_desc(0, 0, 1'b1, 1024);
    prepare(a);
    b = new_desc(1, 2, 1'b0, 1024);
    prepare(b);
    fork
      issue(a, 1'b0, DMA_OP_MOVE, 4'b0001);
      begin
        wait (axi.rvalid && axi.rready);
        t0 = cycle;
        beats = 0;
        while (beats < 256) begin
          @(posedge clk);
          if (axi.rvalid && axi.rready) beats++;
        end
        t1 = cycle;
        ak_tb_log::info($sformatf("read: 256 beats in %0d cycles", t1 - t0));
        check(t1 - t0 <= 256 + 8, "read slower than one beat per cycle");
      end
    join
    wait_front(0, 0);
    check_desc(a);
    fork
      issue(b, 1'b0, DMA_OP_MOVE, 4'b0001);
      begin
        wait (axi.wvalid && axi.wready);
        t0 = cycle;
        beats = 0;
        while (beats < 256) begin
          @(posedge clk);
          if (axi.wvalid && axi.wready) beats++;
        end
        t1 = cycle;
        ak_tb_log::info($sformatf("write: 256 beats in %0d cycles", t1 - t0));
        check(t1 - t0 <= 256 + 8, "write slower than one beat per cycle");
      end
    join
    wait_front(1, 0);
    check_desc(b);

    // Both at once: a read into bank 1 and a write from bank 3
    a = new_desc(0, 1, 1'b1, 1024);
    prepare(a);
    b = new_desc(1, 3, 1'b0, 1024);
    prepare(b);
    fork
      issue(a, 1'b0, DMA_OP_MOVE, 4'b0001);
      issue(b, 1'b0, DMA_OP_MOVE, 4'b0001);
      begin
        int r_beats;
        int w_beats;
        wait (axi.rvalid && axi.rready);
        wait (axi.wvalid && axi.wready);
        r_beats = 0;
        w_beats = 0;
        repeat (200) begin
          @(posedge clk);
          if (axi.rvalid && axi.rready) r_beats++;
          if (axi.wvalid && axi.wready) w_beats++;
        end
        ak_tb_log::info(
            $sformatf(
            "read and write together: %0d read and %0d write beats in 200 cycles", r_beats, w_beats
            ));
        check(r_beats >= 190 && w_beats >= 190,
              "read and write together below one beat per cycle each");
      end
    join
    wait_front(0, 0);
    wait_front(1, 0);
    check_desc(a);
    check_desc(b);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int ready_pct;
    int lat_min;
    int lat_max;
    string seed_name;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 2;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 30;
    if (!$value$plusargs("err=%d", err_pct)) err_pct = 0;
    if (!$value$plusargs("fault=%d", fault_pct)) fault_pct = 0;
    if (!$value$plusargs("words=%d", max_words)) max_words = 256;
    ak_tb_log::test_name = test_name;
    verbose              = $test$plusargs("verbose");
    begin
      string dump_name;
      if ($value$plusargs("dump=%s", dump_name)) dump_fd = $fopen(dump_name, "w");
    end

    rst_n      = 1'b0;
    kill       = '0;
    job        = '0;
    job_valid  = '0;
    own_op     = '0;
    dbg_req    = '0;
    stop       = 1'b0;
    next_addr  = MEM_BASE;
    last_issue = 0;

    sub        = new(axi, ready_pct, lat_min, lat_max, err_pct);
    sub.init();
    sub.keep_log = 1'b1;
    if (!$value$plusargs("interleave=%d", sub.interleave_pct)) sub.interleave_pct = 0;
    fork
      sub.run();
    join_none

    reset_all(4);

    case (test_name)
      "random":    test_random();
      "refused":   test_refused();
      "abort":     test_abort_inflight();
      "late":      test_late_response();
      "errfirst":  test_error_first();
      "kills":     test_kills();
      "reset":     test_reset();
      "quiesce":   test_quiesce();
      "rate":      test_rate();
      "killsweep": test_kill_sweep();
      "killeight": test_kill_eight();
      "killfast":  test_kill_fast();
      "rank":      test_rank();
      default:     ak_tb_log::error($sformatf("unknown test %s", test_name));
    endcase

    // Let the unit drain before the burst check
    repeat (200) @(negedge clk);
    if (test_name != "reset" && test_name != "quiesce") begin
      check_bursts(sub.ar_log, 1'b1);
      check_bursts(sub.aw_log, 1'b0);
    end
    check(axi_idle, "AXI not idle at the end");
    ak_tb_log::info($sformatf(
                    "%0d rank checks, %0d interleaved read beats", rank_checks, interleaved));
    ak_tb_log::info(sub.text());
    ak_tb_log::info($sformatf(
                    "%0d descriptors, %0d stale completions, %0d aborts, %0d kills, longest release %0d cycles, longest DMA acknowledge %0d cycles",
                    descs.size(),
                    stale_cpl,
                    aborts_seen,
                    kills_done,
                    max_release,
                    max_dma_ack
                    ));
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "none";
    if (dump_fd != 0) $fclose(dump_fd);
    ak_tb_log::summary(seed_name);
    $finish;
  end

endmodule
