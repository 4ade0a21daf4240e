// =============================================================================
// tb_mem.sv : ak_mem unit testbench with its own reference model
// =============================================================================

module tb_mem;
  import ak_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned RELEASE_LIMIT = 64;
  localparam int unsigned STREAM_TIMEOUT = 20000;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  string test_name;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: test %s did not finish in %0d cycles", test_name, WATCHDOG_CYCLES);
      $finish;
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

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
  logic                                    kill_ack;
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

  ak_mem dut (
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
      .o_kill_ack      (kill_ack),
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

  // ===========================================================================
  // Reporting
  // ===========================================================================

  // A broken stream repeats its error on every beat until the watchdog, so
  // the test stops at this count
  localparam int unsigned ERROR_LIMIT = 100;

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s: %s", cycle, test_name, text);
    if (errors >= ERROR_LIMIT) begin
      $error("tb_mem %s: stopped after %0d errors", test_name, errors);
      $finish;
    end
  endfunction

  function automatic void check(bit cond, string text);
    checks++;
    if (!cond) fail(text);
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [31:0] mem_m[NUM_BANK][BANK_WORDS];
  bit          known[NUM_BANK][BANK_WORDS];

  function automatic int imod(int a, int m);
    int r;
    r = a % m;
    if (r < 0) r += m;
    return r;
  endfunction

  function automatic int pow4(int k);
    return 1 << (2 * k);
  endfunction

  function automatic int bit_rev(int x, int w);
    int r;
    r = 0;
    for (int i = 0; i < w; i++) if (((x >> i) & 1) != 0) r |= 1 << (w - 1 - i);
    return r;
  endfunction

  function automatic int digit_rev(int x, int d);
    int r;
    r = 0;
    for (int i = 0; i < d; i++) r += ((x / pow4(i)) % 4) * pow4(d - 1 - i);
    return r;
  endfunction

  function automatic int desc_count(sdesc_t d);
    return (d.count == 0) ? 1024 : int'(d.count);
  endfunction

  // Address of every element up to the first fault, and that element or -1
  function automatic int model_seq(sdesc_t d, ref int addr[$]);
    int n, s, lo, hi, base, w, dd, sz, p, len, o, a, t, x, bb, mm, g;
    n    = desc_count(d);
    s    = int'(signed'(d.step));
    lo   = int'(d.lo);
    hi   = int'(d.hi);
    base = int'(d.base);
    w    = int'(d.step[3:0]);
    dd   = int'(d.step[2:0]);
    sz   = int'(d.step[2:0]);
    p    = int'(d.step[5:3]);
    len  = imod(hi - lo, 1024) + 1;
    o    = imod(base - lo, 1024);
    addr.delete();
    case (d.mode)
      AM_BITREV:                          if (w < 1 || w > 10) return 0;
      AM_DIGITREV:                        if (dd < 1 || dd > 5) return 0;
      AM_FFT:                             if (sz < 1 || sz > 5 || p >= sz) return 0;
      AM_CIRC:                            if (o >= len || 4 * ((s < 0) ? -s : s) > len) return 0;
      AM_LINEAR, AM_STRIDED, AM_INDIRECT: ;
      default:                            return 0;
    endcase
    for (int e = 0; e < n; e++) begin
      case (d.mode)
        AM_LINEAR:   a = base + e;
        AM_STRIDED:  a = base + e * s;
        AM_CIRC: begin
          a = imod(lo + o, 1024);
          o = imod(o + s, len);
        end
        AM_INDIRECT: begin
          t = int'(d.step[9:0]) + e;
          if (t > 1023) return e;
          x = int'(mem_m[d.bank][t][15:0]);
          a = base + x;
        end
        AM_BITREV:   a = base + (e - e % (1 << w)) + bit_rev(e % (1 << w), w);
        AM_DIGITREV: a = base + (e - e % pow4(dd)) + digit_rev(e % pow4(dd), dd);
        default: begin
          bb = e / 4;
          mm = e % 4;
          g  = (bb / pow4(p)) * pow4(p + 1) + mm * pow4(p) + bb % pow4(p);
          if (d.step[6]) g = g - g % pow4(sz) + digit_rev(g % pow4(sz), sz);
          a = base + g;
        end
      endcase
      if (d.mode != AM_CIRC && (a < 0 || a > 1023 || a < lo || a > hi)) return e;
      addr.push_back(a);
    end
    return -1;
  endfunction

  function automatic int sub_of_model(int a);
    int s;
    s = 0;
    for (int i = 0; i < 5; i++) s += (a >> (2 * i)) & 3;
    return s % 4;
  endfunction

  // ===========================================================================
  // Idle drive
  // ===========================================================================

  task automatic drive_idle();
    strm_req    = '0;
    strm_ctl    = '0;
    dma_wr_bank = '0;
    job_valid   = '0;
    job_ready   = '0;
    job         = '0;
    own_op      = '0;
    kill        = '0;
    cap_wr      = '0;
    cap_chan    = '0;
    cap_own     = '0;
    ctl_req     = '0;
    dbg_req     = '0;
    reg_req     = '0;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Scalar and register accesses
  // ===========================================================================

  task automatic dbg_access(int b, int a, bit wr, logic [31:0] wdata, logic [3:0] strobe,
                            output logic [31:0] rdata);
    int n;
    dbg_req.valid = 1'b1;
    dbg_req.write = wr;
    dbg_req.strobe = strobe;
    dbg_req.bank = BANK_W'(b);
    dbg_req.word = WORD_AW'(a);
    dbg_req.wdata = wdata;
    dbg_req.debug = 1'b1;
    dbg_req.group = '0;
    // The request is taken at the edge after a negedge that shows ready
    n = 0;
    #1;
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
    @(negedge clk);
  endtask

  task automatic dbg_write(int b, int a, logic [31:0] v);
    logic [31:0] dummy;
    dbg_access(b, a, 1'b1, v, 4'hF, dummy);
    mem_m[b][a] = v;
    known[b][a] = 1'b1;
  endtask

  task automatic dbg_check(int b, int a);
    logic [31:0] v;
    dbg_access(b, a, 1'b0, '0, 4'hF, v);
    if (known[b][a])
      check(v === mem_m[b][a], $sformatf(
            "bank %0d word %0d read %08h, model %08h", b, a, v, mem_m[b][a]));
  endtask

  typedef enum int {
    SC_OK,
    SC_DENY,
    SC_WAIT
  } scalar_out_e;

  task automatic ctl_access(int g, int b, int a, bit wr, logic [31:0] wdata,
                            output scalar_out_e res, output logic [31:0] rdata);
    int n;
    ctl_req.valid = 1'b1;
    ctl_req.write = wr;
    ctl_req.strobe = 4'hF;
    ctl_req.bank = BANK_W'(b);
    ctl_req.word = WORD_AW'(a);
    ctl_req.wdata = wdata;
    ctl_req.debug = 1'b0;
    ctl_req.group = GROUP_W'(g);
    n = 0;
    #1;
    while (!ctl_rsp.ready && n < 1000) begin
      @(negedge clk);
      #1;
      n++;
    end
    @(negedge clk);
    ctl_req = '0;
    n = 0;
    while (!ctl_rsp.rvalid && n < 1000) begin
      @(negedge clk);
      n++;
    end
    check(ctl_rsp.rvalid, "controller access got no response");
    check(!(ctl_rsp.deny && ctl_rsp.wait_handover), "deny and wait_handover together");
    res   = ctl_rsp.deny ? SC_DENY : (ctl_rsp.wait_handover ? SC_WAIT : SC_OK);
    rdata = ctl_rsp.rdata;
    if (res == SC_OK && wr) begin
      mem_m[b][a] = wdata;
      known[b][a] = 1'b1;
    end
    @(negedge clk);
  endtask

  task automatic reg_access(int off, bit wr, logic [31:0] wdata, output logic [31:0] rdata,
                            output bit err);
    reg_req.valid  = 1'b1;
    reg_req.write  = wr;
    reg_req.addr   = ADDR_W'(REG_BASE) + ADDR_W'(off);
    reg_req.strobe = 4'hF;
    reg_req.wdata  = wdata;
    check(reg_rsp.ready, "register bus not ready");
    @(negedge clk);
    reg_req = '0;
    check(reg_rsp.rvalid, "register response not in the next cycle");
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
  endtask

  // ===========================================================================
  // Ownership operations and job issue
  // ===========================================================================

  task automatic wait_not_full(int b);
    int n;
    n = 0;
    while (bank_stat[b].ticket_full && n < STREAM_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
  endtask

  task automatic own_issue(bank_op_e op, int b, int g, int target);
    wait_not_full(b);
    own_op        = '0;
    own_op.valid  = 1'b1;
    own_op.op     = op;
    own_op.bank   = BANK_W'(b);
    own_op.group  = GROUP_W'(g);
    own_op.target = GROUP_W'(target);
    @(negedge clk);
    own_op = '0;
  endtask

  task automatic wait_quiet(int b);
    int n;
    n = 0;
    while (!bank_stat[b].quiet && n < STREAM_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    check(bank_stat[b].quiet, $sformatf("bank %0d never quiet", b));
  endtask

  task automatic claim(int b, int g);
    own_issue(BOP_CLAIM, b, g, g);
    wait_quiet(b);
    check(bank_stat[b].owner.kind === OWN_GROUP && bank_stat[b].owner.id === GROUP_W'(g), $sformatf(
          "claim of bank %0d by %0d not taken", b, g));
  endtask

  task automatic release_bank(int b, int g);
    own_issue(BOP_RELEASE, b, g, g);
    wait_quiet(b);
  endtask

  // Issue one job and return the ticket of each slot
  task automatic issue_job(unit_e unit, int g, sdesc_t d[4], bit [3:0] mask, bit fast,
                           output logic [3:0][TICKET_W-1:0] tickets);
    for (int i = 0; i < 4; i++) if (mask[i]) wait_not_full(int'(d[i].bank));
    job            = '0;
    job.unit       = unit;
    job.group      = GROUP_W'(g);
    job.fast       = fast;
    job.desc_valid = mask;
    for (int i = 0; i < 4; i++) begin
      job.desc[i] = d[i];
      if (mask[i]) job.ticket[i] = bank_stat[d[i].bank].ticket_next;
      tickets[i] = job.ticket[i];
    end
    job_valid[unit] = 1'b1;
    job_ready[unit] = 1'b1;
    @(negedge clk);
    job_valid = '0;
    job_ready = '0;
    job       = '0;
  endtask

  task automatic wait_served(int b, logic [TICKET_W-1:0] t);
    int n;
    n = 0;
    while (bank_stat[b].ticket_serve != t && n < STREAM_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    check(bank_stat[b].ticket_serve === t, $sformatf("bank %0d ticket %0d never served", b, t));
  endtask

  task automatic port_load(int p, sdesc_t d);
    strm_ctl[p]      = '0;
    strm_ctl[p].load = 1'b1;
    strm_ctl[p].desc = d;
    @(negedge clk);
    strm_ctl[p] = '0;
  endtask

  task automatic port_drop(int p, int b);
    strm_ctl[p]           = '0;
    strm_ctl[p].drop      = 1'b1;
    strm_ctl[p].desc.bank = BANK_W'(b);
    @(negedge clk);
    strm_ctl[p] = '0;
  endtask

  // ===========================================================================
  // Streams
  // ===========================================================================

  typedef struct {
    int beats;
    int first_cycle;
    int last_cycle;
    bit fault;
    bit wr_last_seen;
  } stream_res_t;

  // Read a whole stream and compare every element with the model
  task automatic stream_read(int p, sdesc_t d, int ready_pct, output stream_res_t res);
    int addr[$];
    int f;
    int n;
    int beats;
    int got;
    int idle_n;
    bit done;
    bit rdy;
    f      = model_seq(d, addr);
    n      = desc_count(d);
    beats  = (n + 3) / 4;
    got    = 0;
    done   = 1'b0;
    res    = '{default: 0};
    idle_n = 0;
    while (!done) begin
      @(negedge clk);
      rdy = ($urandom_range(99) < ready_pct);
      strm_req[p].rd_ready = rdy;
      #1;
      idle_n++;
      if (strm_rsp[p].rd_valid && rdy) begin
        for (int l = 0; l < 4; l++) begin
          int e;
          e = got * 4 + l;
          check(strm_rsp[p].rd_mask[l] === (e < n), $sformatf(
                "port %0d beat %0d lane %0d mask wrong", p, got, l));
          if (strm_rsp[p].rd_mask[l]) begin
            if (f >= 0 && e >= f) begin
              fail($sformatf("port %0d element %0d delivered at or after fault element %0d", p, e, f
                   ));
            end else if (known[d.bank][addr[e]]) begin
              check(strm_rsp[p].rd_data[l] === mem_m[d.bank][addr[e]], $sformatf(
                    "port %0d mode %0d element %0d addr %0d read %08h, model %08h",
                    p,
                    d.mode,
                    e,
                    addr[e],
                    strm_rsp[p].rd_data[l],
                    mem_m[d.bank][addr[e]]
                    ));
            end
          end
        end
        check(strm_rsp[p].rd_last === (got === beats - 1), $sformatf(
              "port %0d rd_last wrong at beat %0d", p, got));
        if (got == 0) res.first_cycle = int'(cycle);
        res.last_cycle = int'(cycle);
        if (strm_rsp[p].rd_last) done = 1'b1;
        got++;
      end
      if (strm_rsp[p].fault && !res.fault) begin
        res.fault = 1'b1;
        idle_n    = STREAM_TIMEOUT - 16;
      end
      if (idle_n >= STREAM_TIMEOUT) begin
        done = 1'b1;
        if (!res.fault) fail($sformatf("port %0d read stream timed out after %0d beats", p, got));
      end
    end
    strm_req[p].rd_ready = 1'b0;
    res.beats = got;
    check(res.fault === (f >= 0), $sformatf(
          "port %0d mode %0d fault %0d, model fault at %0d", p, d.mode, res.fault, f));
  endtask

  // Write a whole stream with the given element data and update the model
  task automatic stream_write(int p, sdesc_t d, int valid_pct, bit random_mask,
                              output stream_res_t res);
    int addr[$];
    int f;
    int n;
    int beats;
    int k;
    int wait_n;
    logic [31:0] data[];
    bit [3:0] lmask[];
    f     = model_seq(d, addr);
    n     = desc_count(d);
    beats = (n + 3) / 4;
    data  = new[beats * 4];
    lmask = new[beats];
    foreach (data[i]) data[i] = $urandom();
    foreach (lmask[i]) lmask[i] = random_mask ? 4'($urandom()) : 4'hF;
    res = '{default: 0};
    k = 0;
    wait_n = 0;
    while (k < beats && !strm_rsp[p].fault && wait_n < STREAM_TIMEOUT) begin
      @(negedge clk);
      wait_n++;
      strm_req[p].wr_valid = ($urandom_range(99) < valid_pct);
      strm_req[p].wr_mask  = lmask[k];
      for (int l = 0; l < 4; l++) strm_req[p].wr_data[l] = data[k*4+l];
      #1;
      if (strm_rsp[p].wr_last) res.wr_last_seen = 1'b1;
      if (strm_req[p].wr_valid && strm_rsp[p].wr_ready) begin
        if (k == 0) res.first_cycle = int'(cycle);
        res.last_cycle = int'(cycle);
        k++;
      end
    end
    @(negedge clk);
    strm_req[p].wr_valid = 1'b0;
    if (strm_rsp[p].wr_last) res.wr_last_seen = 1'b1;
    res.beats = k;

    // Wait for the generator, then apply the writes to the model
    wait_n = 0;
    while (!strm_rsp[p].idle && wait_n < STREAM_TIMEOUT) begin
      @(negedge clk);
      wait_n++;
      if (strm_rsp[p].wr_last) res.wr_last_seen = 1'b1;
    end
    check(strm_rsp[p].idle, $sformatf("port %0d write stream never idle", p));
    res.fault = strm_rsp[p].fault;
    check(res.fault === (f >= 0), $sformatf(
          "port %0d write fault %0d, model fault at %0d, descriptor %p", p, res.fault, f, d));
    if (f < 0) begin
      check(res.wr_last_seen, $sformatf("port %0d write stream without wr_last", p));
      for (int e = 0; e < n; e++) begin
        if (lmask[e/4][e%4]) begin
          mem_m[d.bank][addr[e]] = data[e];
          known[d.bank][addr[e]] = 1'b1;
        end
      end
    end else begin
      // Elements before the fault may or may not have been written
      for (int e = 0; e < f; e++) known[d.bank][addr[e]] = 1'b0;
    end
  endtask

  // One job with one stream
  task automatic run_stream(unit_e unit, int slot, int p, int g, sdesc_t d, bit fast, int pct,
                            bit random_mask, output stream_res_t res);
    sdesc_t ds[4];
    logic [3:0][TICKET_W-1:0] tk;
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(unit, g, ds, 4'(1 << slot), fast, tk);
    wait_served(int'(d.bank), tk[slot]);
    if (!fast) port_load(p, d);
    if (d.dir == DIR_WRITE) stream_write(p, d, pct, random_mask, res);
    else stream_read(p, d, pct, res);
    port_drop(p, int'(d.bank));
  endtask

  // Fill a bank with random words through a linear write stream
  task automatic fill_bank(int b, int g);
    sdesc_t d;
    stream_res_t res;
    d       = '0;
    d.bank  = BANK_W'(b);
    d.mode  = AM_LINEAR;
    d.dir   = DIR_WRITE;
    d.lo    = '0;
    d.hi    = 10'd1023;
    d.base  = '0;
    d.count = '0;
    run_stream(UNIT_CALU, 2, int'(PORT_CALU_D), g, d, 1'b0, 100, 1'b0, res);
  endtask

  // ===========================================================================
  // Random descriptors
  // ===========================================================================

  function automatic sdesc_t rand_desc(int b, bit dir, bit allow_fault);
    sdesc_t d;
    int n, s, w, dd, sz, p, len;
    d      = '0;
    d.bank = BANK_W'(b);
    d.dir  = dir;
    d.lo   = '0;
    d.hi   = 10'd1023;
    d.mode = amode_e'($urandom_range(6));
    case (d.mode)
      AM_LINEAR: begin
        d.base = WORD_AW'($urandom_range(1023));
        n      = $urandom_range(1, 300);
        if (!allow_fault && d.base + n > 1024) n = 1024 - d.base;
        d.count = COUNT_W'(n);
      end
      AM_STRIDED: begin
        case ($urandom_range(
            3
        ))
          0: s = pow4($urandom_range(4));
          1: s = -pow4($urandom_range(3));
          default: s = int'($urandom_range(32)) - 16;
        endcase
        n = $urandom_range(1, 120);
        d.step = STEP_W'(s);
        d.count = COUNT_W'(n);
        if (s >= 0)
          d.base = WORD_AW'($urandom_range(
              1023 - ((allow_fault ? 0 : 1) * s * (n - 1) > 1023 ? 0 :
                                                        (allow_fault ? 0 : s * (n - 1)))
          ));
        else
          d.base = WORD_AW'(1023 - $urandom_range(
              1023 - ((allow_fault ? 0 : -s * (n - 1)) > 1023 ? 0 :
                                                              (allow_fault ? 0 : -s * (n - 1)))
          ));
      end
      AM_CIRC: begin
        d.lo   = WORD_AW'($urandom_range(1023));
        len    = $urandom_range(4, 200);
        d.hi   = WORD_AW'(imod(int'(d.lo) + len - 1, 1024));
        d.base = WORD_AW'(imod(int'(d.lo) + int'($urandom_range(len - 1)), 1024));
        s      = int'($urandom_range(2 * (len / 4))) - len / 4;
        if ($urandom_range(3) == 0) s = 1;
        d.step  = STEP_W'(s);
        d.count = COUNT_W'($urandom_range(1, 400));
      end
      AM_INDIRECT: begin
        // Table at 512 and above, data below it, so writes never touch the table
        n       = $urandom_range(1, 64);
        d.step  = STEP_W'(512 + $urandom_range(400));
        d.count = COUNT_W'(n);
        d.base  = WORD_AW'($urandom_range(100));
        d.hi    = 10'd511;
      end
      AM_BITREV: begin
        w = $urandom_range(1, 10);
        d.step = STEP_W'(w);
        n = $urandom_range(1, (1 << w) > 256 ? 256 : 2 * (1 << w));
        d.count = COUNT_W'(n);
        d.base = ($urandom_range(1) != 0) ? '0 :
            WORD_AW'($urandom_range(1023 - n - (1 << w) < 0 ? 0 : 1023 - n - (1 << w)));
      end
      AM_DIGITREV: begin
        dd = $urandom_range(1, 4);
        d.step = STEP_W'(dd);
        n = $urandom_range(1, pow4(dd) > 256 ? 256 : 2 * pow4(dd));
        d.count = COUNT_W'(n);
        d.base = WORD_AW'(pow4(
            dd
        ) * $urandom_range(
            1023 / pow4(
                dd
            ) - (n + pow4(
                dd
            ) - 1) / pow4(
                dd
            ) < 0 ? 0 : 1023 / pow4(
                dd
            ) - (n + pow4(
                dd
            ) - 1) / pow4(
                dd
            )
        ));
      end
      default: begin
        sz      = $urandom_range(1, 4);
        p       = $urandom_range(sz - 1);
        d.step  = STEP_W'(sz | (p << 3) | (int'($urandom_range(1)) << 6));
        d.count = COUNT_W'(pow4(sz));
        d.base  = WORD_AW'(pow4(sz) * $urandom_range(1024 / pow4(sz) - 1));
        if ($urandom_range(3) == 0) d.base = WORD_AW'($urandom_range(1024 - pow4(sz)));
      end
    endcase

    // Occasional faults by a narrowed window or a bad argument
    if (allow_fault && $urandom_range(5) == 0) begin
      case ($urandom_range(
          2
      ))
        0: if (d.mode != AM_CIRC) d.hi = WORD_AW'($urandom_range(1023));
        1: if (d.mode != AM_CIRC) d.lo = WORD_AW'($urandom_range(1023));
        default: begin
          d.mode = amode_e'($urandom_range(3, 7));
          d.step = STEP_W'($urandom());
        end
      endcase
      // An index table stays above word 511 and the data below it, because a
      // write stream over its own table has no fixed outcome
      if (d.mode == AM_INDIRECT) begin
        d.step[9] = 1'b1;
        if (d.hi > 10'd511) d.hi = 10'd511;
      end
    end
    return d;
  endfunction

  // Index table of an indirect descriptor, written through the debug port
  task automatic write_table(sdesc_t d);
    int n;
    n = desc_count(d);
    if (d.mode != AM_INDIRECT) return;
    for (int e = 0; e < n && int'(d.step[9:0]) + e < 1024; e++) begin
      logic [31:0] v;
      v = $urandom();
      v[15:0] = 16'($urandom_range(511 - int'(d.base)));
      if ($urandom_range(30) == 0) v[15:0] = 16'($urandom_range(65535));
      dbg_write(int'(d.bank), int'(d.step[9:0]) + e, v);
    end
  endtask

  // ===========================================================================
  // Test modes
  // ===========================================================================

  task automatic test_modes(int rounds);
    stream_res_t res;
    sdesc_t d;
    int faults;
    faults = 0;
    for (int b = 0; b < 4; b++) begin
      claim(b, 3);
      fill_bank(b, 3);
    end
    for (int r = 0; r < rounds; r++) begin
      int b;
      bit dir;
      b   = $urandom_range(3);
      dir = $urandom_range(1);
      d   = rand_desc(b, dir, 1'b1);
      write_table(d);
      run_stream(UNIT_CALU, 0, int'(PORT_CALU_A), 3, d, 1'b0, $urandom_range(30, 100),
                 dir && $urandom_range(1), res);
      if (res.fault) faults++;

      // Read back the elements the model knows, through the debug port
      if (dir == DIR_WRITE && (r % 4) == 0) begin
        int addr[$];
        void'(model_seq(d, addr));
        for (int i = 0; i < addr.size() && i < 16; i++)
        dbg_check(b, addr[$urandom_range(addr.size()-1)]);
      end
    end
    $display("tb_mem modes: %0d streams, %0d with a bounds fault", rounds, faults);
    check(faults > 0, "no stream met a bounds fault");
    for (int b = 0; b < 4; b++) release_bank(b, 3);
  endtask

  // ===========================================================================
  // Test rate
  // ===========================================================================

  task automatic test_rate();
    stream_res_t res;
    sdesc_t d;
    claim(4, 5);
    fill_bank(4, 5);
    for (int r = 0; r < 4; r++) begin
      for (int dir = 0; dir < 2; dir++) begin
        d       = '0;
        d.bank  = 4'd4;
        d.mode  = AM_LINEAR;
        d.dir   = 1'(dir);
        d.hi    = 10'd1023;
        d.base  = WORD_AW'(100 + r);
        d.count = COUNT_W'(256);
        run_stream(UNIT_CMAC0, 0, int'(PORT_CMAC0_A), 5, d, 1'b0, 100, 1'b0, res);
        check(res.last_cycle - res.first_cycle === 63, $sformatf(
              "linear dir %0d base %0d took %0d cycles for 64 beats",
              dir,
              100 + r,
              res.last_cycle - res.first_cycle + 1
              ));
      end
    end
    for (int sz = 1; sz <= 5; sz++) begin
      for (int p = 0; p < sz; p++) begin
        for (int rv = 0; rv < 2; rv++) begin
          int beats;
          d       = '0;
          d.bank  = 4'd4;
          d.mode  = AM_FFT;
          d.dir   = 1'(rv);
          d.hi    = 10'd1023;
          d.step  = STEP_W'(sz | (p << 3) | (rv << 6));
          d.count = COUNT_W'(pow4(sz) & 10'h3FF);
          d.base  = '0;
          beats   = pow4(sz) / 4;
          run_stream(UNIT_CMAC0, 1, int'(PORT_CMAC0_B), 5, d, 1'b0, 100, 1'b0, res);
          check(res.last_cycle - res.first_cycle === beats - 1, $sformatf(
                "FFT S %0d p %0d r %0d took %0d cycles for %0d beats",
                sz,
                p,
                rv,
                res.last_cycle - res.first_cycle + 1,
                beats
                ));
        end
      end
    end

    // Strided by a power of four from an aligned base
    for (int k = 0; k <= 4; k++) begin
      int n;
      int cycles;
      n = (1024 / pow4(k) < 64) ? 1024 / pow4(k) : 64;
      d = '0;
      d.bank = 4'd4;
      d.mode = AM_STRIDED;
      d.hi = 10'd1023;
      d.step = STEP_W'(pow4(k));
      d.count = COUNT_W'(n);
      if (k == 4) d.base = '0;
      else d.base = WORD_AW'(pow4(k + 1) * $urandom_range((1024 - n * pow4(k)) / pow4(k + 1)));
      run_stream(UNIT_CMAC0, 0, int'(PORT_CMAC0_A), 5, d, 1'b0, 100, 1'b0, res);
      cycles = res.last_cycle - res.first_cycle + 1;
      check(cycles === n / 4, $sformatf(
            "strided step %0d took %0d cycles for %0d beats", d.step, cycles, n / 4));
    end

    // Circular unit step from unaligned windows that wrap at the bank edge
    for (int r = 0; r < 8; r++) begin
      int cycles, len, n;
      d = '0;
      d.bank = 4'd4;
      d.mode = AM_CIRC;
      d.dir = 1'($urandom_range(1));
      d.lo = WORD_AW'($urandom_range(900, 1023));
      d.hi = WORD_AW'($urandom_range(50, 200));
      len = imod(int'(d.hi) - int'(d.lo), 1024) + 1;
      d.base = WORD_AW'(imod(int'(d.lo) + int'($urandom_range(len - 1)), 1024));
      d.step = STEP_W'(1);
      n = $urandom_range(300, 800);
      d.count = COUNT_W'(n);
      run_stream(UNIT_CMAC0, 0, int'(PORT_CMAC0_A), 5, d, 1'b0, 100, 1'b0, res);
      cycles = res.last_cycle - res.first_cycle + 1;
      check(cycles <= (n + 3) / 4 + 2 * (n / len + 2), $sformatf(
            "circular unit step took %0d cycles for %0d beats, window %0d", cycles, (n + 3) / 4, len
            ));
    end

    // Load to first read beat
    begin
      sdesc_t ds[4];
      logic [3:0][TICKET_W-1:0] tk;
      int load_cycle;
      d       = '0;
      d.bank  = 4'd4;
      d.mode  = AM_LINEAR;
      d.hi    = 10'd1023;
      d.count = COUNT_W'(16);
      for (int i = 0; i < 4; i++) ds[i] = d;
      issue_job(UNIT_CMAC0, 5, ds, 4'b0001, 1'b0, tk);
      wait_served(4, tk[0]);
      load_cycle = int'(cycle);
      port_load(int'(PORT_CMAC0_A), d);
      stream_read(int'(PORT_CMAC0_A), d, 100, res);
      port_drop(int'(PORT_CMAC0_A), 4);
      $display("tb_mem rate: first read beat %0d cycles after the load",
               res.first_cycle - load_cycle);
      check(res.first_cycle - load_cycle <= 8,
            "first read beat later than 8 cycles after the load");
    end

    // Unit stride from an odd base collides and is split
    d       = '0;
    d.bank  = 4'd4;
    d.mode  = AM_STRIDED;
    d.hi    = 10'd1023;
    d.step  = STEP_W'(1);
    d.base  = WORD_AW'(3);
    d.count = COUNT_W'(64);
    run_stream(UNIT_CMAC0, 0, int'(PORT_CMAC0_A), 5, d, 1'b0, 100, 1'b0, res);
    check(res.last_cycle - res.first_cycle > 15, "split stream ran at full rate");
    release_bank(4, 5);
  endtask

  // ===========================================================================
  // Test conc
  // ===========================================================================

  int cap_writes;

  task automatic capture_traffic(int cycles, int b, int chan, int lo, int hi);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      cap_wr[chan].valid = ($urandom_range(3) == 0);
      cap_wr[chan].bank  = BANK_W'(b);
      cap_wr[chan].word  = WORD_AW'($urandom_range(lo, hi));
      cap_wr[chan].data  = $urandom();
      cap_chan[chan]     = CHAN_W'(chan);
      if (cap_wr[chan].valid) begin
        mem_m[b][cap_wr[chan].word] = cap_wr[chan].data;
        known[b][cap_wr[chan].word] = 1'b1;
        cap_writes++;
      end
    end
    @(negedge clk);
    cap_wr[chan] = '0;
  endtask

  task automatic cap_bind(int chan, bit [NUM_BANK-1:0] banks);
    cap_own[chan]       = '0;
    cap_own[chan].valid = 1'b1;
    cap_own[chan].op    = COP_BIND;
    cap_own[chan].banks = banks;
    @(negedge clk);
    cap_own[chan] = '0;
  endtask

  task automatic cap_op(int chan, cap_op_e op, int g);
    cap_own[chan]       = '0;
    cap_own[chan].valid = 1'b1;
    cap_own[chan].op    = op;
    cap_own[chan].group = GROUP_W'(g);
    @(negedge clk);
    cap_own[chan] = '0;
  endtask

  task automatic test_conc(int rounds);
    stream_res_t r0, r1, r2, r3;
    sdesc_t d0, d1, d2, d3;
    claim(6, 7);
    claim(7, 7);
    claim(8, 7);
    fill_bank(6, 7);
    fill_bank(7, 7);
    fill_bank(8, 7);
    cap_bind(0, 16'h0200);
    for (int a = 0; a < BANK_WORDS; a++) if (a < 160 || a > 890) dbg_write(9, a, $urandom());
    cap_bind(1, 16'h0400);
    check(bank_stat[9].owner.kind === OWN_CHAN && bank_stat[10].home.kind === OWN_CHAN,
          "capture bind not taken");
    cap_writes = 0;
    for (int r = 0; r < rounds; r++) begin
      // Streams stay below word 768 of a capture bank, capture writes above it
      d0 = rand_desc(6, DIR_READ, 1'b0);
      d1 = rand_desc(7, DIR_WRITE, 1'b0);
      d2 = rand_desc(8, $urandom_range(1), 1'b0);
      d3 = '0;
      write_table(d0);
      write_table(d1);
      write_table(d2);
      // Capture bank 9 is handed to group 7 for a read stream while capture goes on
      if (r == 0) begin
        cap_op(0, COP_HAND, 7);
        check(bank_stat[9].owner.kind === OWN_GROUP && bank_stat[9].owner.id === 5'd7,
              "hand-over not taken");
        check(ev_post[9].valid && ev_post[9].group === 5'd7 && ev_post[9].ev === EV_BANK,
              "no BANK event on hand-over");
      end
      // The ring read wraps at the bank edge while capture writes words 300 to 700
      d3.bank = 4'd9;
      d3.mode = AM_CIRC;
      d3.lo = WORD_AW'($urandom_range(900, 1020));
      d3.hi = WORD_AW'($urandom_range(0, 150));
      d3.base = WORD_AW
          '($urandom_range(1) ? $urandom_range(int'(d3.lo), 1023) : $urandom_range(int'(d3.hi)));
      d3.step = STEP_W'($urandom_range(1, 4));
      d3.count = COUNT_W'($urandom_range(1, 400));
      fork
        run_stream(UNIT_CMAC0, 0, int'(PORT_CMAC0_A), 7, d0, 1'b0, 80, 1'b0, r0);
        begin
          repeat (2) @(negedge clk);
          run_stream(UNIT_CMAC1, 1, int'(PORT_CMAC1_B), 7, d1, 1'b0, 80, 1'b1, r1);
        end
        begin
          repeat (4) @(negedge clk);
          run_stream(UNIT_BIT, 2, int'(PORT_BIT_TAB), 7, d2, 1'b0, 90, 1'b0, r2);
        end
        begin
          repeat (6) @(negedge clk);
          run_stream(UNIT_VIT, 0, int'(PORT_VIT_IN), 7, d3, 1'b0, 70, 1'b0, r3);
        end
        capture_traffic(300, 9, 0, 300, 700);
        capture_traffic(300, 10, 1, 0, 1023);
        begin
          for (int i = 0; i < 10; i++) begin
            int a;
            a = $urandom_range(768, 1023);
            dbg_check(6, a);
          end
        end
      join
    end
    for (int i = 0; i < 32; i++) dbg_check(10, $urandom_range(1023));
    for (int i = 0; i < 32; i++) dbg_check(9, $urandom_range(300, 700));
    check(cap_writes > 0, "no capture writes");
    release_bank(9, 7);
    check(bank_stat[9].owner.kind === OWN_CHAN && bank_stat[9].owner.id === 5'd0,
          "ring bank not back home");
    repeat (2) @(negedge clk);
    check(chan_home === 2'b11, "channel home status not set");
    cap_op(0, COP_UNBIND, 0);
    cap_op(1, COP_UNBIND, 0);
    check(bank_stat[9].owner.kind === OWN_FREE && bank_stat[10].home.kind === OWN_FREE,
          "unbind not taken");
    release_bank(6, 7);
    release_bank(7, 7);
    release_bank(8, 7);
  endtask

  // ===========================================================================
  // Test scalar
  // ===========================================================================

  task automatic test_scalar();
    scalar_out_e res;
    logic [31:0] v;
    logic [31:0] old;
    sdesc_t d;
    logic [3:0][TICKET_W-1:0] tk;
    sdesc_t ds[4];

    claim(11, 2);
    dbg_write(11, 5, 32'h1234_5678);
    ctl_access(2, 11, 5, 1'b0, '0, res, v);
    check(res === SC_OK && v === 32'h1234_5678, "owner read failed");
    ctl_access(2, 11, 6, 1'b1, 32'hCAFE_0001, res, v);
    check(res === SC_OK, "owner write failed");
    dbg_check(11, 6);
    ctl_access(3, 11, 5, 1'b0, '0, res, v);
    check(res === SC_DENY, "non-owner read not denied");
    ctl_access(3, 11, 5, 1'b1, 32'hDEAD_BEEF, res, v);
    check(res === SC_DENY, "non-owner write not denied");
    dbg_check(11, 5);

    // Pending hand-over, a job of 2 holds the bank while 2 gives it to 3
    d       = '0;
    d.bank  = 4'd11;
    d.mode  = AM_LINEAR;
    d.hi    = 10'd1023;
    d.count = COUNT_W'(8);
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(UNIT_CALU, 2, ds, 4'b0001, 1'b0, tk);
    own_issue(BOP_GIVE, 11, 2, 3);
    ctl_access(3, 11, 5, 1'b0, '0, res, v);
    check(res === SC_WAIT, "pending receiver not told to wait");
    ctl_access(4, 11, 5, 1'b0, '0, res, v);
    check(res === SC_DENY, "third group not denied");
    wait_served(11, tk[0]);
    port_load(int'(PORT_CALU_A), d);
    begin
      stream_res_t sr;
      stream_read(int'(PORT_CALU_A), d, 100, sr);
    end
    port_drop(int'(PORT_CALU_A), 11);
    wait_quiet(11);
    check(bank_stat[11].owner.id === 5'd3, "give not served");
    ctl_access(3, 11, 5, 1'b0, '0, res, v);
    check(res === SC_OK && v === 32'h1234_5678, "receiver read after hand-over failed");

    // Partial strobes through the debug port
    old = mem_m[11][5];
    dbg_access(11, 5, 1'b1, 32'hAABB_CCDD, 4'b0101, v);
    mem_m[11][5] = {old[31:24], 8'hBB, old[15:8], 8'hDD};
    dbg_check(11, 5);
    dbg_access(11, 5, 1'b1, 32'h1100_0000, 4'b1000, v);
    mem_m[11][5][31:24] = 8'h11;
    dbg_check(11, 5);
    release_bank(11, 3);
  endtask

  // ===========================================================================
  // Test own
  // ===========================================================================

  task automatic kill_group(int g, output int ack_cycles);
    int n;
    kill.valid = 1'b1;
    kill.groups = NUM_GROUP'(1) << g;
    n = 0;
    @(negedge clk);
    while (!kill_ack && n < 200) begin
      @(negedge clk);
      n++;
    end
    ack_cycles = n + 1;
    check(kill_ack, $sformatf("no kill acknowledge for group %0d", g));
    check(ack_cycles <= RELEASE_LIMIT, $sformatf("kill of %0d took %0d cycles", g, ack_cycles));
    kill = '0;
    repeat (2) @(negedge clk);
  endtask

  task automatic check_owner(int b, own_kind_e kind, int id, string what);
    check(
        bank_stat[b].owner.kind === kind && (kind === OWN_FREE || bank_stat[b].owner.id === GROUP_W'(id)),
        $sformatf(
        "%s: bank %0d owner %0d/%0d, expected %0d/%0d",
        what,
        b,
        bank_stat[b].owner.kind,
        bank_stat[b].owner.id,
        kind,
        id
        ));
  endtask

  bit [NUM_GROUP-1:0] bank_events[NUM_BANK];

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANK; b++) begin
      if (rst_n && ev_post[b].valid) begin
        if (ev_post[b].ev != EV_BANK) fail("bank event with the wrong event number");
        bank_events[b][ev_post[b].group] <= 1'b1;
      end
    end
  end

  task automatic test_own();
    sdesc_t d;
    sdesc_t ds[4];
    logic [3:0][TICKET_W-1:0] tk_n;
    logic [3:0][TICKET_W-1:0] tk_g;
    logic [3:0][TICKET_W-1:0] tk_h;
    int ack;
    scalar_out_e res;
    logic [31:0] v;
    stream_res_t sr;

    // Ticket limit
    claim(12, 1);
    d       = '0;
    d.bank  = 4'd12;
    d.mode  = AM_LINEAR;
    d.hi    = 10'd1023;
    d.count = COUNT_W'(4);
    for (int i = 0; i < 4; i++) ds[i] = d;
    for (int i = 0; i < 4; i++) issue_job(UNIT_CALU, 1, ds, 4'b0001, 1'b0, tk_n);
    check(bank_stat[12].ticket_full, "four tickets do not show ticket_full");
    check(!bank_stat[12].quiet, "outstanding tickets show quiet");
    for (int i = 0; i < 4; i++) begin
      wait_served(12, TICKET_W'(bank_stat[12].ticket_serve));
      port_load(int'(PORT_CALU_A), d);
      stream_read(int'(PORT_CALU_A), d, 100, sr);
      port_drop(int'(PORT_CALU_A), 12);
    end
    wait_quiet(12);

    // Give, event and release
    bank_events[12] = '0;
    own_issue(BOP_GIVE, 12, 1, 2);
    check(bank_stat[12].owner_final.id === 5'd2, "final owner not updated at the issue edge");
    wait_quiet(12);
    @(negedge clk);
    check_owner(12, OWN_GROUP, 2, "give");
    check(bank_events[12][2], "no BANK event to the receiver");
    release_bank(12, 2);
    check_owner(12, OWN_FREE, 0, "release");

    // n runs a long job on B and queues release(B), g claims B and queues a
    // job on it, and g is aborted
    claim(13, 1);
    d.bank  = 4'd13;
    d.count = COUNT_W'(256);
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(UNIT_CMAC0, 1, ds, 4'b0001, 1'b0, tk_n);
    wait_served(13, tk_n[0]);
    port_load(int'(PORT_CMAC0_A), d);
    own_issue(BOP_RELEASE, 13, 1, 1);
    own_issue(BOP_CLAIM, 13, 2, 2);
    issue_job(UNIT_CALU, 2, ds, 4'b0001, 1'b0, tk_g);
    check(bank_stat[13].ticket_next === TICKET_W'(tk_n[0] + 4), "tickets not taken in issue order");
    check_owner(13, OWN_GROUP, 1, "before abort");
    kill_group(2, ack);
    $display("tb_mem own: kill acknowledged after %0d cycles", ack);
    check(bank_stat[13].owner_final.kind === OWN_FREE, "final owner not home after the abort");
    check(bank_stat[13].ticket_serve === tk_n[0], "n's running job lost its ticket");
    stream_read(int'(PORT_CMAC0_A), d, 50, sr);
    port_drop(int'(PORT_CMAC0_A), 13);
    wait_quiet(13);
    check_owner(13, OWN_FREE, 0, "after n's release and g's aborted claim");

    // g owns bank 5 and runs J1, gives 5 to h behind J1, h issues J2, g is
    // aborted. J2 must run on a bank that h owns.
    claim(5, 2);
    fill_bank(5, 2);
    bank_events[5] = '0;
    d.bank = 4'd5;
    d.count = COUNT_W'(512);
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(UNIT_CMAC1, 2, ds, 4'b0001, 1'b0, tk_g);
    wait_served(5, tk_g[0]);
    port_load(int'(PORT_CMAC1_A), d);
    // J1 stalls with its output unread, so it is still running at the abort
    repeat (5) @(negedge clk);
    own_issue(BOP_GIVE, 5, 2, 4);
    d.count = COUNT_W'(16);
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(UNIT_CALU, 4, ds, 4'b0001, 1'b0, tk_h);
    ctl_access(4, 5, 0, 1'b0, '0, res, v);
    check(res === SC_WAIT, "h not told to wait for the pending give");
    check(!strm_rsp[PORT_CMAC1_A].idle, "J1 not running at the abort");
    // The unit drops the port it loaded for the aborted job a few cycles in
    fork
      kill_group(2, ack);
      begin
        repeat (4) @(negedge clk);
        port_drop(int'(PORT_CMAC1_A), 5);
      end
    join
    $display("tb_mem own: kill acknowledged after %0d cycles", ack);
    wait_served(5, tk_h[0]);
    check_owner(5, OWN_GROUP, 4, "J2 start");
    repeat (2) @(negedge clk);
    check(bank_events[5][4], "h got no BANK event");
    port_load(int'(PORT_CALU_A), d);
    stream_read(int'(PORT_CALU_A), d, 100, sr);
    check(!sr.fault && sr.beats === 4, "J2 did not run");
    port_drop(int'(PORT_CALU_A), 5);
    ctl_access(4, 5, 0, 1'b0, '0, res, v);
    check(res === SC_OK, "h's scalar access did not succeed");
    wait_quiet(5);
    check_owner(5, OWN_GROUP, 4, "end");
    release_bank(5, 4);

    // Abort of a group that owns an idle bank
    claim(14, 6);
    kill_group(6, ack);
    check_owner(14, OWN_FREE, 0, "idle bank after abort");

    // An abort squashes the remaining writes of a running write stream
    claim(14, 6);
    d       = '0;
    d.bank  = 4'd14;
    d.mode  = AM_LINEAR;
    d.dir   = DIR_WRITE;
    d.hi    = 10'd1023;
    d.count = '0;
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(UNIT_CMAC0, 6, ds, 4'b0100, 1'b0, tk_g);
    wait_served(14, tk_g[2]);
    port_load(int'(PORT_CMAC0_D), d);
    strm_req[PORT_CMAC0_D].wr_valid = 1'b1;
    strm_req[PORT_CMAC0_D].wr_mask  = 4'hF;
    repeat (20) @(negedge clk);
    fork
      kill_group(6, ack);
      begin
        repeat (2) @(negedge clk);
        check(!strm_rsp[PORT_CMAC0_D].wr_ready, "write port still ready after the abort");
        repeat (3) @(negedge clk);
        strm_req[PORT_CMAC0_D].wr_valid = 1'b0;
        port_drop(int'(PORT_CMAC0_D), 14);
      end
    join
    wait_quiet(14);
    check_owner(14, OWN_FREE, 0, "written bank after abort");
    for (int a = 0; a < BANK_WORDS; a++) known[14][a] = 1'b0;

    // The DMA to-bank port holds two banks, one per descriptor
    claim(1, 8);
    claim(2, 8);
    for (int b = 1; b <= 2; b++) begin
      d       = '0;
      d.bank  = BANK_W'(b);
      d.mode  = AM_LINEAR;
      d.dir   = DIR_WRITE;
      d.hi    = 10'd1023;
      d.base  = WORD_AW'(40 * b);
      d.count = COUNT_W'(8);
      for (int i = 0; i < 4; i++) ds[i] = d;
      issue_job(UNIT_DMA, 8, ds, 4'b0001, 1'b0, tk_g);
      wait_served(b, tk_g[0]);
      port_load(int'(PORT_DMA_TO), d);
    end
    begin
      int k;
      int n;
      k = 0;
      n = 0;
      while (k < 4 && n < 200) begin
        @(negedge clk);
        dma_wr_bank                    = BANK_W'(1 + (k % 2));
        strm_req[PORT_DMA_TO].wr_valid = 1'b1;
        strm_req[PORT_DMA_TO].wr_mask  = 4'hF;
        for (int l = 0; l < 4; l++)
        strm_req[PORT_DMA_TO].wr_data[l] = 32'(1000 * (1 + k % 2) + 4 * (k / 2) + l);
        #1;
        if (strm_rsp[PORT_DMA_TO].wr_ready) begin
          for (int l = 0; l < 4; l++) begin
            mem_m[1+k%2][40*(1+k%2)+4*(k/2)+l] = 32'(1000 * (1 + k % 2) + 4 * (k / 2) + l);
            known[1+k%2][40*(1+k%2)+4*(k/2)+l] = 1'b1;
          end
          k++;
        end
        n++;
      end
      @(negedge clk);
      strm_req[PORT_DMA_TO] = '0;
      check(k === 4, "DMA to-bank beats not taken");
      repeat (8) @(negedge clk);
      for (int b = 1; b <= 2; b++) begin
        dma_wr_bank = BANK_W'(b);
        #1;
        check(strm_rsp[PORT_DMA_TO].idle, $sformatf("DMA bank %0d not idle", b));
        @(negedge clk);
        port_drop(int'(PORT_DMA_TO), b);
      end
      for (int b = 1; b <= 2; b++) for (int a = 0; a < 8; a++) dbg_check(b, 40 * b + a);
    end
    release_bank(1, 8);
    release_bank(2, 8);

    // A reload on the connected port reverses the bank between two passes
    claim(15, 6);
    d = '0;
    d.bank = 4'd15;
    d.mode = AM_FFT;
    d.dir = DIR_WRITE;
    d.hi = 10'd1023;
    d.step = STEP_W'(3 | (1 << 3));
    d.count = COUNT_W'(64);
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(UNIT_CMAC1, 6, ds, 4'b0010, 1'b0, tk_g);
    wait_served(15, tk_g[1]);
    port_load(int'(PORT_CMAC1_B), d);
    stream_write(int'(PORT_CMAC1_B), d, 100, 1'b0, sr);
    d.dir  = DIR_READ;
    d.step = STEP_W'(3 | (2 << 3) | (1 << 6));
    port_load(int'(PORT_CMAC1_B), d);
    stream_read(int'(PORT_CMAC1_B), d, 100, sr);
    check(!sr.fault && sr.beats === 16, "read pass after the reload did not run");
    port_drop(int'(PORT_CMAC1_B), 15);
    wait_quiet(15);
    release_bank(15, 6);

    // A ticket of a slot without a stream port is skipped when served
    claim(15, 6);
    d       = '0;
    d.bank  = 4'd15;
    d.mode  = AM_LINEAR;
    d.hi    = 10'd1023;
    d.count = COUNT_W'(8);
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(UNIT_CMAC0, 6, ds, 4'b1000, 1'b0, tk_g);
    repeat (3) @(negedge clk);
    check(bank_stat[15].quiet, "ticket of a slot without a port not skipped");
    release_bank(15, 6);

    // Fast start, connection live in the cycle after the issue
    claim(15, 6);
    d       = '0;
    d.bank  = 4'd15;
    d.mode  = AM_LINEAR;
    d.dir   = DIR_READ;
    d.hi    = 10'd1023;
    d.count = COUNT_W'(8);
    for (int i = 0; i < 4; i++) ds[i] = d;
    issue_job(UNIT_BIT, 6, ds, 4'b0001, 1'b1, tk_g);
    check(!strm_rsp[PORT_BIT_IN].idle,
          "fast start port not connected in the cycle after the issue");
    stream_read(int'(PORT_BIT_IN), d, 100, sr);
    port_drop(int'(PORT_BIT_IN), 15);
    wait_quiet(15);
    release_bank(15, 6);
  endtask

  // ===========================================================================
  // Test kill_hand
  // ===========================================================================

  // The front end can send a ring hand-over decided in the first kill cycle
  // of the packet group, so it reaches ak_mem in the cycle after, when
  // ak_mem takes the kill. Each round hands the ring to the killed group at
  // another offset from the first kill cycle. The ring must end at its
  // channel and the acknowledge must rise within the release limit.
  task automatic test_kill_hand();
    int offsets[5] = '{0, 1, 2, 3, 6};

    cap_bind(0, NUM_BANK'(1) << 4);
    repeat (3) @(negedge clk);
    check_owner(4, OWN_CHAN, 0, "ring before the kills");

    foreach (offsets[i]) begin
      int d;
      int n;
      int ack_at;
      d = offsets[i];
      check(chan_home[0], $sformatf("offset %0d: channel 0 does not have its ring", d));
      bank_events[4] = '0;

      // Kill in cycle 0, hand-over in cycle d
      kill.valid  = 1'b1;
      kill.groups = NUM_GROUP'(1) << 5;
      ack_at      = -1;
      n           = 0;
      while (n < 200 && (ack_at < 0 || n <= d + 4)) begin
        cap_own[0] = '0;
        if (n == d) begin
          cap_own[0].valid = 1'b1;
          cap_own[0].op    = COP_HAND;
          cap_own[0].group = GROUP_W'(5);
        end
        @(negedge clk);
        n++;
        if (kill_ack && ack_at < 0) ack_at = n;
      end
      cap_own[0] = '0;

      check(ack_at > 0, $sformatf("offset %0d: no kill acknowledge", d));
      check(ack_at <= RELEASE_LIMIT, $sformatf("offset %0d: kill of 5 took %0d cycles", d, ack_at));
      check(kill_ack, $sformatf("offset %0d: acknowledge low after the hand-over", d));
      kill = '0;
      repeat (5) @(negedge clk);
      check_owner(4, OWN_CHAN, 0, $sformatf("offset %0d: ring after the abort", d));

      // Only a hand-over taken before ak_mem sees the kill reaches the group
      if (d > 0) begin
        check(!bank_events[4][5], $sformatf("offset %0d: bank event posted to the killed group", d));
      end
    end
  endtask

  // ===========================================================================
  // Test rand_own
  // ===========================================================================

  typedef struct {
    int                  g;
    int                  b;
    logic [TICKET_W-1:0] ticket;
    int                  count;
    bit                  killed;
  } rjob_t;

  localparam int NUM_RUNIT = 5;
  localparam int NUM_RBANK = 4;

  rjob_t rq[NUM_RUNIT][$];
  // The model's final owner is 0 for FREE, 1 to 4 for a group or CHAN0 for
  // capture channel 0, which is the home of the last bank
  localparam int CHAN0 = 100;
  int m_final      [NUM_RBANK];
  int m_home       [NUM_RBANK];
  bit rand_stop;
  int kill_busy;
  int jobs_run;
  int jobs_dropped;
  int kills_done;

  function automatic unit_e runit(int u);
    case (u)
      0:       return UNIT_CMAC0;
      1:       return UNIT_CMAC1;
      2:       return UNIT_CALU;
      3:       return UNIT_VIT;
      default: return UNIT_BIT;
    endcase
  endfunction

  function automatic int rport(int u);
    case (u)
      0:       return int'(PORT_CMAC0_A);
      1:       return int'(PORT_CMAC1_A);
      2:       return int'(PORT_CALU_A);
      3:       return int'(PORT_VIT_IN);
      default: return int'(PORT_BIT_IN);
    endcase
  endfunction

  // A unit runs its queue in order, drops what it loaded and skips killed jobs
  task automatic unit_proc(int u);
    int p;
    p = rport(u);
    while (!(rand_stop && rq[u].size() == 0)) begin
      @(negedge clk);
      if (rq[u].size() != 0) begin
        sdesc_t d;
        int got, n, beats;
        rjob_t j;
        j = rq[u][0];
        n = 0;
        while (!rq[u][0].killed && bank_stat[j.b].ticket_serve != j.ticket && n < STREAM_TIMEOUT) begin
          @(negedge clk);
          n++;
        end
        if (rq[u][0].killed) begin
          void'(rq[u].pop_front());
          jobs_dropped++;
          continue;
        end
        check(n < STREAM_TIMEOUT, $sformatf("unit %0d job on bank %0d never served", u, j.b));
        check(bank_stat[j.b].owner.kind === OWN_GROUP && bank_stat[j.b].owner.id === GROUP_W'(j.g),
              $sformatf(
              "job of group %0d starts on bank %0d owned by %0d/%0d",
              j.g,
              j.b,
              bank_stat[j.b].owner.kind,
              bank_stat[j.b].owner.id
              ));
        d       = '0;
        d.bank  = BANK_W'(j.b);
        d.mode  = AM_LINEAR;
        d.hi    = 10'd1023;
        d.count = COUNT_W'(j.count);
        port_load(p, d);
        beats = (j.count + 3) / 4;
        got   = 0;
        n     = 0;
        while (got < beats && !rq[u][0].killed && n < STREAM_TIMEOUT) begin
          @(negedge clk);
          strm_req[p].rd_ready = ($urandom_range(3) != 0);
          #1;
          if (strm_rsp[p].rd_valid && strm_req[p].rd_ready) got++;
          n++;
        end
        @(negedge clk);
        strm_req[p].rd_ready = 1'b0;
        check(got === beats || rq[u][0].killed, $sformatf(
              "unit %0d stream stopped at beat %0d", u, got));
        if (!rq[u][0].killed) begin
          n = 0;
          while (!strm_rsp[p].idle && n < 100) begin
            @(negedge clk);
            n++;
          end
        end
        port_drop(p, j.b);
        if (rq[u][0].killed) jobs_dropped++;
        else jobs_run++;
        void'(rq[u].pop_front());
      end
    end
  endtask

  task automatic kill_proc(int g);
    int ack;
    kill_busy = g;
    for (int u = 0; u < NUM_RUNIT; u++) begin
      for (int i = 0; i < rq[u].size(); i++) if (rq[u][i].g == g) rq[u][i].killed = 1'b1;
    end
    fork
      kill_group(g, ack);
      // ak_mem takes the kill one cycle after it rises, so the final owners
      // change one edge later, after the checks of that negedge
      begin
        @(negedge clk);
        #2;
        for (int b = 0; b < NUM_RBANK; b++) if (m_final[b] == g) m_final[b] = m_home[b];
      end
    join
    kills_done++;
    kill_busy = 0;
  endtask

  task automatic test_rand_own(int rounds);
    rand_stop    = 1'b0;
    kill_busy    = 0;
    jobs_run     = 0;
    jobs_dropped = 0;
    kills_done   = 0;
    for (int b = 0; b < NUM_RBANK; b++) begin
      m_final[b] = 0;
      m_home[b]  = 0;
    end
    cap_bind(0, 16'(1 << (NUM_RBANK - 1)));
    m_final[NUM_RBANK-1] = CHAN0;
    m_home[NUM_RBANK-1]  = CHAN0;
    fork
      unit_proc(0);
      unit_proc(1);
      unit_proc(2);
      unit_proc(3);
      unit_proc(4);
      begin
        for (int r = 0; r < rounds; r++) begin
          int g, b, h, u, act;
          @(negedge clk);
          for (int k = 0; k < NUM_RBANK; k++) begin
            check(
                (m_final[k] === 0) ? (bank_stat[k].owner_final.kind === OWN_FREE) :
                  (m_final[k] === CHAN0) ? (bank_stat[k].owner_final.kind === OWN_CHAN) :
                  (bank_stat[k].owner_final.kind === OWN_GROUP && bank_stat[k].owner_final.id === GROUP_W'(m_final[k])),
                $sformatf(
                "bank %0d final owner %0d/%0d, model %0d",
                k,
                bank_stat[k].owner_final.kind,
                bank_stat[k].owner_final.id,
                m_final[k]
                ));
          end
          g = $urandom_range(1, 4);
          b = $urandom_range(NUM_RBANK - 1);
          if (g == kill_busy || bank_stat[b].ticket_full) continue;
          if (kill_busy == 0 && $urandom_range(60) == 0) begin
            fork
              kill_proc(g);
            join_none
            continue;
          end
          act = $urandom_range(9);
          if (m_final[b] == 0) begin
            own_issue(BOP_CLAIM, b, g, g);
            m_final[b] = g;
          end else if (m_final[b] == CHAN0) begin
            // A trigger hands the ring bank over once it is home and quiet
            if (bank_stat[b].owner.kind == OWN_CHAN && bank_stat[b].quiet) begin
              cap_op(0, COP_HAND, g);
              m_final[b] = g;
            end
          end else if (m_final[b] == g) begin
            if (act < 6) begin
              sdesc_t ds[4];
              logic [3:0][TICKET_W-1:0] tk;
              rjob_t j;
              u = $urandom_range(NUM_RUNIT - 1);
              for (int i = 0; i < 4; i++) begin
                ds[i]       = '0;
                ds[i].bank  = BANK_W'(b);
                ds[i].mode  = AM_LINEAR;
                ds[i].hi    = 10'd1023;
                ds[i].count = COUNT_W'($urandom_range(4, 40));
              end
              issue_job(runit(u), g, ds, 4'b0001, 1'b0, tk);
              j.g      = g;
              j.b      = b;
              j.ticket = tk[0];
              j.count  = int'(ds[0].count);
              j.killed = 1'b0;
              rq[u].push_back(j);
            end else if (act < 8) begin
              h = $urandom_range(1, 4);
              if (h == kill_busy) continue;
              own_issue(BOP_GIVE, b, g, h);
              m_final[b] = h;
            end else begin
              own_issue(BOP_RELEASE, b, g, g);
              m_final[b] = m_home[b];
            end
          end
        end
        while (kill_busy != 0) @(negedge clk);
        rand_stop = 1'b1;
      end
    join
    for (int b = 0; b < NUM_RBANK; b++) begin
      wait_quiet(b);
      repeat (2) @(negedge clk);
      check(
          (m_final[b] === 0) ? (bank_stat[b].owner.kind === OWN_FREE) :
            (m_final[b] === CHAN0) ? (bank_stat[b].owner.kind === OWN_CHAN) :
            (bank_stat[b].owner.kind === OWN_GROUP && bank_stat[b].owner.id === GROUP_W'(m_final[b])),
          $sformatf(
          "bank %0d owner at the end %0d/%0d, model %0d",
          b,
          bank_stat[b].owner.kind,
          bank_stat[b].owner.id,
          m_final[b]
          ));
      if (m_final[b] != 0 && m_final[b] != CHAN0) release_bank(b, m_final[b]);
    end
    repeat (2) @(negedge clk);
    check(chan_home[0], "ring bank not home at the end");
    cap_op(0, COP_UNBIND, 0);
    $display("tb_mem rand_own: %0d jobs run, %0d dropped by %0d aborts", jobs_run, jobs_dropped,
             kills_done);
    check(jobs_run > 0 && kills_done > 0, "random ownership test did too little");
  endtask

  // ===========================================================================
  // Test regs
  // ===========================================================================

  task automatic test_regs();
    logic [31:0] v;
    bit err;
    claim(3, 9);
    reg_access(12'hA00 + 8 * 3, 1'b0, '0, v, err);
    check(!err && v[6:5] === 2'd1 && v[4:0] === 5'd9 && v[14:13] === 2'd1 && v[12:8] === 5'd9,
          $sformatf("BANK_STAT read %08h", v));
    reg_access(12'hA00 + 8 * 3, 1'b1, '0, v, err);
    check(err, "write to BANK_STAT not refused");
    reg_access(12'hA04 + 8 * 3, 1'b1, 32'h101, v, err);
    check(err, "bind of an owned bank not refused");
    release_bank(3, 9);
    reg_access(12'hA04 + 8 * 3, 1'b1, 32'h101, v, err);
    check(!err && bank_stat[3].home.kind === OWN_CHAN && bank_stat[3].owner.id === 5'd1,
          "bind refused");
    reg_access(12'hA04 + 8 * 3, 1'b0, '0, v, err);
    check(!err && v === 32'h101, $sformatf("BANK_CTRL read %08h", v));
    @(negedge clk);
    reg_access(12'hA80, 1'b0, '0, v, err);
    check(!err && v[1] === 1'b1, $sformatf("CHAN_HOME read %08h", v));
    reg_access(12'hA04 + 8 * 3, 1'b1, 32'h000, v, err);
    check(!err && bank_stat[3].home.kind === OWN_FREE && bank_stat[3].owner.kind === OWN_FREE,
          "unbind refused");
    reg_access(12'hA84, 1'b0, '0, v, err);
    check(err, "unmapped offset not refused");
  endtask

  // ===========================================================================
  // Test reset
  // ===========================================================================

  task automatic test_reset();
    sdesc_t d;
    stream_res_t sr;
    logic [31:0] v;
    bit err;
    claim(0, 1);
    claim(1, 1);
    fill_bank(0, 1);
    d       = '0;
    d.bank  = 4'd1;
    d.mode  = AM_LINEAR;
    d.dir   = DIR_WRITE;
    d.hi    = 10'd1023;
    d.count = '0;
    fork
      run_stream(UNIT_CALU, 0, int'(PORT_CALU_A), 1, d, 1'b0, 100, 1'b0, sr);
      repeat (40) @(negedge clk);
    join_any
    disable fork;
    for (int a = 0; a < BANK_WORDS; a++) known[1][a] = 1'b0;
    do_reset(3);

    // Debug read and register read in the first cycle after reset
    dbg_req.valid  = 1'b1;
    dbg_req.bank   = 4'd0;
    dbg_req.word   = 10'd17;
    dbg_req.strobe = 4'hF;
    dbg_req.debug  = 1'b1;
    #1;
    check(dbg_rsp.ready, "debug port not ready in the first cycle after reset");
    @(negedge clk);
    dbg_req = '0;
    repeat (4) begin
      if (!dbg_rsp.rvalid) @(negedge clk);
    end
    check(dbg_rsp.rvalid && dbg_rsp.rdata === mem_m[0][17], "first read after reset wrong");
    reg_access(12'hA00, 1'b0, '0, v, err);
    check(!err && v === 32'h0, $sformatf("bank 0 status after reset %08h", v));
    for (int b = 0; b < NUM_BANK; b++) begin
      check(
          bank_stat[b].owner.kind === OWN_FREE && bank_stat[b].home.kind === OWN_FREE && bank_stat[b].quiet,
          $sformatf("bank %0d not FREE after reset", b));
    end
    for (int p = 0; p < NUM_PORT; p++)
      check(strm_rsp[p].idle && !strm_rsp[p].rd_valid, "port busy after reset");

    // The banks work again
    claim(0, 1);
    d.bank = 4'd0;
    d.dir  = DIR_READ;
    run_stream(UNIT_CALU, 0, int'(PORT_CALU_A), 1, d, 1'b0, 100, 1'b0, sr);
    release_bank(0, 1);
  endtask

  // ===========================================================================
  // Test reset of one cycle
  // ===========================================================================

  task automatic test_reset_one();
    sdesc_t ds[4];
    sdesc_t d;
    stream_res_t sr;
    logic [3:0][TICKET_W-1:0] tk;

    // Job holding banks 1 and 2
    claim(1, 1);
    claim(2, 1);
    for (int i = 0; i < 4; i++) begin
      ds[i]       = '0;
      ds[i].mode  = AM_LINEAR;
      ds[i].dir   = DIR_READ;
      ds[i].hi    = 10'd1023;
      ds[i].count = '0;
    end
    ds[0].bank = 4'd1;
    ds[1].bank = 4'd2;
    issue_job(UNIT_CALU, 1, ds, 4'b0011, 1'b0, tk);
    wait_served(1, tk[0]);
    wait_served(2, tk[1]);
    for (int b = 1; b <= 2; b++) begin
      check(bank_stat[b].ticket_next === TICKET_W'(2) && bank_stat[b].ticket_serve === TICKET_W'(1),
            $sformatf("bank %0d not at ticket next 2, serve 1 before the reset", b));
    end
    repeat (5) @(negedge clk);

    // Reset low at exactly one edge
    for (int b = 0; b < NUM_BANK; b++) for (int a = 0; a < BANK_WORDS; a++) known[b][a] = 1'b0;
    do_reset(1);
    for (int b = 0; b < NUM_BANK; b++) begin
      check(
          bank_stat[b].owner.kind === OWN_FREE && bank_stat[b].home.kind === OWN_FREE && bank_stat[b].quiet,
          $sformatf("bank %0d not FREE after a one-cycle reset", b));
    end

    // Traffic again on the same banks
    claim(1, 2);
    claim(2, 2);
    fill_bank(1, 2);
    d       = '0;
    d.bank  = 4'd1;
    d.mode  = AM_LINEAR;
    d.dir   = DIR_READ;
    d.hi    = 10'd1023;
    d.count = '0;
    run_stream(UNIT_CALU, 0, int'(PORT_CALU_A), 2, d, 1'b0, 100, 1'b0, sr);
    release_bank(1, 2);
    release_bank(2, 2);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int rounds;
    drive_idle();
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 100;
    for (int b = 0; b < NUM_BANK; b++) begin
      for (int a = 0; a < BANK_WORDS; a++) known[b][a] = 1'b0;
      bank_events[b] = '0;
    end
    do_reset(4);
    @(negedge clk);

    case (test_name)
      "modes":  test_modes(rounds);
      "rate":   test_rate();
      "conc":   test_conc(rounds);
      "scalar": test_scalar();
      "own":    test_own();
      "regs":   test_regs();
      "rand_own": test_rand_own(rounds);
      "reset":  test_reset();
      "reset_one": test_reset_one();
      "kill_hand": test_kill_hand();
      "all": begin
        test_modes(rounds);
        test_rate();
        test_scalar();
        test_own();
        test_regs();
        test_conc(rounds / 10 + 1);
        test_rand_own(rounds * 5);
        test_reset();
        test_reset_one();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(negedge clk);
    $display("tb_mem %s: %0d checks, %0d errors, %0d cycles", test_name, checks, errors, cycle);
    if (errors != 0) $error("tb_mem %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
