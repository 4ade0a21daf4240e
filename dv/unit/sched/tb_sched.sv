// =============================================================================
// tb_sched.sv : ak_sched unit testbench with a controller stand-in
// =============================================================================

module tb_sched;
  import ak_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RELEASE_LIMIT = 64;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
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

  ctl2sched_t                      ctl;
  sched2ctl_t                      sched;
  abort_req_t                      abort_ctl;
  abort_req_t                      abort_dma;
  fault_rec_t   [     NUM_CTX-1:0] fault;
  ev_post_t     [  2*NUM_CHAN-1:0] dfe_ev;
  ev_post_t     [    NUM_BANK-1:0] mem_ev;
  logic         [    NUM_UNIT-1:0] cpl_valid;
  cpl_t         [    NUM_UNIT-1:0] cpl;
  logic         [    NUM_UNIT-1:0] cpl_ready;
  logic                            fwd_valid;
  cpl_t                            fwd;
  kill_t                           kill;
  logic         [NUM_KILL_ACK-1:0] kill_ack;
  logic                            rearm_valid;
  logic         [   NUM_GROUP-1:0] rearm_groups;
  bus_req_t                        reg_req;
  bus_rsp_t                        reg_rsp;
  logic         [     NUM_CTX-1:0] post_mask;
  logic         [     NUM_IRQ-1:0] irq_set;
  logic         [      TIME_W-1:0] now;
  logic                            quiet;
  abort_trace_t                    abort_trace;

  ak_sched dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ctl        (ctl),
      .o_sched      (sched),
      .i_abort_ctl  (abort_ctl),
      .i_fault      (fault),
      .i_abort_dma  (abort_dma),
      .i_dfe_ev     (dfe_ev),
      .i_mem_ev     (mem_ev),
      .i_cpl_valid  (cpl_valid),
      .i_cpl        (cpl),
      .o_cpl_ready  (cpl_ready),
      .o_cpl_valid  (fwd_valid),
      .o_cpl        (fwd),
      .o_kill       (kill),
      .i_kill_ack   (kill_ack),
      .o_rearm_valid(rearm_valid),
      .o_rearm_groups(rearm_groups),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp),
      .i_post_mask  (post_mask),
      .o_irq_set    (irq_set),
      .o_time       (now),
      .o_quiet      (quiet),
      .o_abort_trace(abort_trace)
  );

  // ===========================================================================
  // Register addresses
  // ===========================================================================

  function automatic logic [ADDR_W-1:0] ctx_reg(int n, int off);
    return REG_BASE + ADDR_W'(32'h100 + 32'h40 * n + off);
  endfunction

  function automatic logic [ADDR_W-1:0] grp_reg(int g, int off);
    return REG_BASE + ADDR_W'(32'h400 + 32'h20 * g + off);
  endfunction

  function automatic logic [ADDR_W-1:0] tmr_reg(int k, int off);
    return REG_BASE + ADDR_W'(32'h800 + 32'h10 * k + off);
  endfunction

  // ===========================================================================
  // Kill acknowledge stand-ins, each with its own drop time
  // ===========================================================================

  int unsigned ack_delay[NUM_KILL_ACK];
  int unsigned ack_count[NUM_KILL_ACK];
  int unsigned ack_delay_max = 8;

  always @(posedge clk) begin
    for (int k = 0; k < NUM_KILL_ACK; k++) begin
      if (!rst_n || !kill.valid) begin
        ack_count[k] <= 0;
        kill_ack[k]  <= 1'b0;
        ack_delay[k] <= $urandom_range(ack_delay_max, 0);
      end else begin
        ack_count[k] <= ack_count[k] + 1;
        kill_ack[k]  <= (ack_count[k] >= ack_delay[k]);
      end
    end
  end

  // ===========================================================================
  // Completion sources, one queue per unit
  // ===========================================================================

  cpl_t cpl_queue[NUM_UNIT][$];

  always @(posedge clk) begin
    for (int u = 0; u < NUM_UNIT; u++) begin
      if (!rst_n) begin
        cpl_queue[u].delete();
      end else if (cpl_valid[u] && cpl_ready[u]) begin
        void'(cpl_queue[u].pop_front());
      end
    end
  end

  always @(negedge clk) begin
    for (int u = 0; u < NUM_UNIT; u++) begin
      cpl_valid[u] = (cpl_queue[u].size() != 0);
      cpl[u]       = (cpl_queue[u].size() != 0) ? cpl_queue[u][0] : '0;
    end
  end

  function automatic cpl_t make_cpl(int unit, int ctx_n, int group, int epoch, cpl_status_e status);
    cpl_t record;
    record        = '0;
    record.unit   = unit_e'(unit);
    record.ctx    = CTX_W'(ctx_n);
    record.group  = GROUP_W'(group);
    record.epoch  = EPOCH_W'(epoch);
    record.status = status;
    record.result = {$urandom, $urandom};
    return record;
  endfunction

  // ===========================================================================
  // Bus and controller drivers (inputs change at the falling edge)
  // ===========================================================================

  task automatic idle_inputs();
    ctl       = '0;
    abort_ctl = '0;
    abort_dma = '0;
    dfe_ev    = '0;
    mem_ev    = '0;
    reg_req   = '0;
    post_mask = '0;
  endtask

  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic reg_access(input logic write, input logic [ADDR_W-1:0] addr,
                            input logic [31:0] wdata, input logic [3:0] strobe,
                            output logic [31:0] rdata, output logic err);
    reg_req.valid  = 1'b1;
    reg_req.write  = write;
    reg_req.addr   = addr;
    reg_req.wdata  = wdata;
    reg_req.strobe = strobe;
    do @(posedge clk); while (!reg_rsp.ready);
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.rvalid) begin
      @(posedge clk);
      @(negedge clk);
    end
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
    tick();
  endtask

  task automatic reg_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        err;
    reg_access(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write 0x%05h answered with an error", addr));
  endtask

  task automatic reg_read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic err;
    reg_access(1'b0, addr, '0, 4'hF, data, err);
    if (err) fail($sformatf("read 0x%05h answered with an error", addr));
  endtask

  task automatic expect_reg(input logic [ADDR_W-1:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf(
           "%s: 0x%05h reads 0x%08h, expected 0x%08h under mask 0x%08h",
           what,
           addr,
           data,
           value,
           mask
           ));
    end
  endtask

  task automatic fail(input string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endtask

  // ===========================================================================
  // Reference order of two contexts, written from the ranking rules
  // ===========================================================================

  logic [NUM_GROUP-1:0]             m_armed;
  logic [NUM_GROUP-1:0][TIME_W-1:0] m_abs;
  int                               m_class [NUM_GROUP];
  int                               m_prio  [NUM_GROUP];
  int                               m_group [  NUM_CTX];

  // Remaining time relative to now as a signed number, then class, priority
  // and context number, compared as a tuple.
  function automatic bit model_ahead(int a, int b, logic [TIME_W-1:0] t);
    int ga = m_group[a];
    int gb = m_group[b];
    longint ra;
    longint rb;
    if (m_armed[ga] != m_armed[gb]) return m_armed[ga];
    if (m_armed[ga]) begin
      ra = longint'($signed(m_abs[ga] - t));
      rb = longint'($signed(m_abs[gb] - t));
      if (ra != rb) return ra < rb;
    end
    if (m_class[ga] != m_class[gb]) return m_class[ga] < m_class[gb];
    if (m_prio[ga] != m_prio[gb]) return m_prio[ga] > m_prio[gb];
    return a < b;
  endfunction

  task automatic model_picks(input logic [NUM_CTX-1:0] ready_set, input logic [TIME_W-1:0] t,
                             output int first, output int second);
    int order[$];
    for (int c = 0; c < NUM_CTX; c++) if (ready_set[c]) order.push_back(c);
    // insertion sort with the reference order
    for (int i = 1; i < order.size(); i++) begin
      int j = i;
      while (j > 0 && model_ahead(
          order[j], order[j-1], t
      )) begin
        int tmp = order[j];
        order[j]   = order[j-1];
        order[j-1] = tmp;
        j--;
      end
    end
    first  = (order.size() > 0) ? order[0] : -1;
    second = (order.size() > 1) ? order[1] : -1;
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic do_reset(int n = 3);
    rst_n = 1'b0;
    idle_inputs();
    repeat (n) @(negedge clk);
    rst_n   = 1'b1;
    m_armed = '0;
    m_abs   = '0;
    for (int g = 0; g < NUM_GROUP; g++) begin
      m_class[g] = 0;
      m_prio[g]  = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) m_group[c] = 0;
  endtask

  task automatic set_group_sched(int g, int class_v, int prio_v);
    reg_write(grp_reg(g, 'h04), 32'(class_v) | (32'(prio_v) << 4));
    m_class[g] = class_v;
    m_prio[g]  = prio_v;
  endtask

  task automatic bind_ctx(int c, int g);
    reg_write(ctx_reg(c, 'h10), 32'(g));
    m_group[c] = g;
  endtask

  task automatic ctx_cmd(int c, logic [3:0] bits);
    reg_write(ctx_reg(c, 'h00), 32'(bits));
  endtask

  function automatic ctx_state_e state_of(int c);
    return dut.u_ctx.state_v[c];
  endfunction

  task automatic expect_state(int c, ctx_state_e st, string what);
    if (state_of(c) !== st)
      fail($sformatf("%s: context %0d is %s, expected %s", what, c, state_of(c).name(), st.name()));
  endtask

  // Controller stand-in: start issuing from a context
  task automatic ctl_run(int c);
    ctl.run_valid = 1'b1;
    ctl.run_ctx   = CTX_W'(c);
    tick();
  endtask

  task automatic ctl_leave(int c, leave_e kind, logic [15:0] mask = '0, logic [5:0] unit_mask = '0);
    ctl.leave_valid = 1'b1;
    ctl.leave_ctx   = CTX_W'(c);
    ctl.leave_kind  = kind;
    ctl.leave_mask  = mask;
    ctl.leave_units = unit_mask;
    tick();
  endtask

  task automatic ctl_rearm(int g, logic [31:0] rel);
    ctl.rearm_valid = 1'b1;
    ctl.rearm_group = GROUP_W'(g);
    ctl.rearm_rel = rel;
    m_armed[g] = 1'b1;
    m_abs[g] = now + rel;
    tick();
    // the table takes the record one cycle later
    tick();
  endtask

  task automatic wait_state(int c, ctx_state_e st, int limit, string what);
    int n = 0;
    while (state_of(
        c
    ) != st && n < limit) begin
      tick();
      n++;
    end
    if (state_of(c) !== st) fail($sformatf("%s: context %0d never became %s", what, c, st.name()));
  endtask

  // Time moved close to the 2^32 wrap through the time register
  logic [31:0] forced_time;

  task automatic move_time(logic [31:0] value);
    forced_time = value;
    @(negedge clk);
    force dut.now_r = forced_time;
    @(negedge clk);
    release dut.now_r;
  endtask

  // ===========================================================================
  // Test: pick order against the reference, run_first and yield
  // ===========================================================================

  task automatic test_pick(int rounds);
    int first;
    int second;
    int started = 0;
    // deadlines lie on both sides of the wrap, and far enough ahead that the
    // watchdog never fires during the test
    move_time(32'hFFEE_0000 + 32'($urandom_range(32'h2_0000, 0)));
    for (int c = 0; c < NUM_CTX; c++) begin
      bind_ctx(c, $urandom_range(NUM_GROUP - 1, 0));
      ctx_cmd(c, 4'b0001);
    end
    for (int r = 0; r < rounds; r++) begin
      int running_ctx;
      // reshape the table
      for (int k = 0; k < 4; k++) begin
        int g = m_group[$urandom_range(NUM_CTX-1, 0)];
        case ($urandom_range(
            3, 0
        ))
          0: set_group_sched(g, $urandom_range(7, 0), $urandom_range(7, 0));
          1: ctl_rearm(g, 32'(1000000 + $urandom_range(200000, 0)));
          2: begin
            reg_write(grp_reg(g, 'h1C), 32'h2);
            m_armed[g] = 1'b0;
          end
          default: begin
            // equal deadlines so that class, priority and number decide
            int other = m_group[$urandom_range(NUM_CTX-1, 0)];
            if (m_armed[other]) begin
              ctl.rearm_valid = 1'b1;
              ctl.rearm_group = GROUP_W'(g);
              ctl.rearm_rel = m_abs[other] - now;
              m_armed[g] = 1'b1;
              m_abs[g] = m_abs[other];
              tick(2);
            end
          end
        endcase
      end
      if ($urandom_range(3, 0) == 0)
        bind_ctx($urandom_range(NUM_CTX - 1, 0), $urandom_range(NUM_GROUP - 1, 0));
      // halt and resume some contexts to change the READY set
      for (int c = 0; c < NUM_CTX; c++) begin
        if (state_of(c) == CS_READY && $urandom_range(3, 0) == 0) ctx_cmd(c, 4'b0010);
        else if (state_of(c) == CS_HALTED && $urandom_range(1, 0) == 0) ctx_cmd(c, 4'b0100);
      end
      tick(4);

      if (dut.miss_set !== '0 || kill.valid)
        fail($sformatf("round %0d: watchdog or abort during the pick test", r));
      model_picks(sched.ready, now, first, second);
      if (sched.pick1_valid !== (first >= 0) || (first >= 0 && sched.pick1_ctx !== CTX_W'(first))) begin
        fail($sformatf(
             "round %0d pick1 %0d/%0d, reference %0d (ready %b)",
             r,
             sched.pick1_valid,
             sched.pick1_ctx,
             first,
             sched.ready
             ));
      end
      if (sched.pick2_valid !== (second >= 0) || (second >= 0 && sched.pick2_ctx !== CTX_W'(second))) begin
        fail($sformatf(
             "round %0d pick2 %0d/%0d, reference %0d (ready %b)",
             r,
             sched.pick2_valid,
             sched.pick2_ctx,
             second,
             sched.ready
             ));
      end
      if (first < 0) continue;

      // run either the first choice or any READY context, then check run_first
      running_ctx = first;
      if ($urandom_range(1, 0) == 0) begin
        do running_ctx = $urandom_range(NUM_CTX - 1, 0); while (!sched.ready[running_ctx]);
      end
      ctl_run(running_ctx);
      expect_state(running_ctx, CS_RUNNING, "run");
      started++;
      tick(2);
      begin
        bit expect_first = 1'b1;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (sched.ready[c] && !model_ahead(running_ctx, c, now)) expect_first = 1'b0;
        end
        if (sched.run_first !== expect_first) begin
          fail($sformatf(
               "round %0d run_first %0d with context %0d running, reference %0d",
               r,
               sched.run_first,
               running_ctx,
               expect_first
               ));
        end
        // a yield of the earliest context keeps it, otherwise it goes back to READY
        if (expect_first) begin
          tick();
          expect_state(running_ctx, CS_RUNNING, "run_first keeps the context");
        end
        ctl_leave(running_ctx, LV_YIELD);
        expect_state(running_ctx, CS_READY, "yield");
      end
    end
    $display("pick: %0d rounds, %0d runs checked", rounds, started);
  endtask

  // ===========================================================================
  // Test: wait, post, vwait and completions
  // ===========================================================================

  task automatic test_wait();
    logic [31:0] data;
    bind_ctx(0, 3);
    bind_ctx(1, 3);
    bind_ctx(2, 9);
    for (int c = 0; c < 3; c++) ctx_cmd(c, 4'b0001);
    tick(2);

    // wait on SW, posted by the controller
    ctl_run(0);
    ctl_leave(0, LV_WAIT, 16'h0080);
    tick(2);
    expect_state(0, CS_WAITING, "wait on SW");
    ctl.post_valid = 1'b1;
    ctl.post_ctx   = 3'd0;
    tick(3);
    expect_state(0, CS_READY, "SW post wakes");
    if (!sched.pending[0][EV_SW]) fail("SW event not pending");
    ctl.ev_clear_valid = 1'b1;
    ctl.ev_clear_ctx   = 3'd0;
    ctl.ev_clear_mask  = 16'h0080;
    tick();
    if (sched.pending[0][EV_SW]) fail("SW event not cleared");

    // post and clear in one cycle keep the bit
    ctl.post_valid     = 1'b1;
    ctl.post_ctx       = 3'd0;
    ctl.ev_clear_valid = 1'b1;
    ctl.ev_clear_ctx   = 3'd0;
    ctl.ev_clear_mask  = 16'h0080;
    tick();
    if (!sched.pending[0][EV_SW]) fail("post lost against a clear in the same cycle");
    ctl.ev_clear_valid = 1'b1;
    ctl.ev_clear_ctx   = 3'd0;
    ctl.ev_clear_mask  = 16'hFFFF;
    tick();

    // group posts from the front end and banks reach both contexts of group 3
    ctl_run(0);
    ctl_leave(0, LV_WAIT, 16'h0004);
    ctl_run(1);
    ctl_leave(1, LV_WAIT, 16'h0040);
    dfe_ev[1].valid = 1'b1;
    dfe_ev[1].group = 5'd3;
    dfe_ev[1].ev    = EV_WMARK0;
    mem_ev[7].valid = 1'b1;
    mem_ev[7].group = 5'd3;
    mem_ev[7].ev    = EV_BANK;
    tick(3);
    expect_state(0, CS_READY, "watermark wakes");
    expect_state(1, CS_READY, "bank post wakes");
    if (sched.pending[2][EV_WMARK0] || sched.pending[2][EV_BANK])
      fail("post reached another group");

    // POST register
    ctl_run(2);
    ctl_leave(2, LV_WAIT, 16'h0080);
    post_mask = 8'b0000_0100;
    tick(3);
    expect_state(2, CS_READY, "POST register wakes");

    // vwait on two units, completions in the same cycle, one of a stale epoch
    ctl_run(2);
    for (int k = 0; k < 3; k++) begin
      ctl.issue_valid = 1'b1;
      ctl.issue_ctx   = 3'd2;
      ctl.issue_unit  = (k == 2) ? UNIT_CALU : UNIT_CMAC0;
      tick();
    end
    if (sched.busy[2] !== 6'b000101) fail($sformatf("busy %b after three issues", sched.busy[2]));
    reg_read(ctx_reg(2, 'h2C), data);
    if (data[3:0] !== 4'd2 || data[11:8] !== 4'd1) fail($sformatf("CTX_JOBS 0x%08h", data));
    ctl_leave(2, LV_VWAIT, '0, 6'b000101);
    tick(2);
    expect_state(2, CS_WAITING, "vwait");
    cpl_queue[0].push_back(make_cpl(0, 2, 9, 0, CST_DONE));
    cpl_queue[2].push_back(make_cpl(2, 2, 9, 0, CST_DONE));
    cpl_queue[1].push_back(make_cpl(1, 2, 9, 5, CST_DONE));
    tick(6);
    if (fwd_valid) fail("unexpected forwarded record");
    if (sched.busy[2] !== 6'b000001) fail($sformatf("busy %b after two completions", sched.busy[2]));
    expect_state(2, CS_WAITING, "vwait with one job left");
    cpl_queue[0].push_back(make_cpl(0, 2, 9, 0, CST_DONE));
    tick(4);
    expect_state(2, CS_READY, "vwait released");
    if (!sched.pending[2][EV_JOB]) fail("JOB event not posted");

    // DMA completion posts DMA and JOB
    ctl_run(2);
    ctl.issue_valid = 1'b1;
    ctl.issue_ctx   = 3'd2;
    ctl.issue_unit  = UNIT_DMA;
    tick();
    ctl_leave(2, LV_WAIT, 16'h0020);
    cpl_queue[5].push_back(make_cpl(5, 2, 9, 0, CST_DONE));
    tick(4);
    expect_state(2, CS_READY, "DMA completion wakes");

    // retry waits resume on the RETRY event
    ctl_run(1);
    ctl_leave(1, LV_RETRY, 16'h8000);
    wait_state(1, CS_READY, 20, "retry");
    $display("wait: done");
  endtask

  // ===========================================================================
  // Test: timers
  // ===========================================================================

  task automatic test_timer();
    longint unsigned t0;
    longint unsigned t1;
    bind_ctx(4, 12);
    ctx_cmd(4, 4'b0001);
    ctl_run(4);
    ctl_leave(4, LV_WAIT, 16'h0400);
    reg_write(tmr_reg(2, 'h4), 32'd50);
    reg_write(tmr_reg(2, 'h0), 32'h0000_0C03);
    t0 = cycle;
    wait_state(4, CS_READY, 200, "timer 2");
    t1 = cycle;
    $display("timer: event after %0d cycles for a period of 50", t1 - t0);
    ctl_run(4);
    ctl.ev_clear_valid = 1'b1;
    ctl.ev_clear_ctx   = 3'd4;
    ctl.ev_clear_mask  = 16'h0400;
    tick();
    ctl_leave(4, LV_WAIT, 16'h0400);
    t0 = cycle;
    wait_state(4, CS_READY, 200, "periodic timer 2");
    if (cycle - t0 > 52 || cycle - t0 < 40) fail($sformatf("period %0d cycles", cycle - t0));
    reg_write(tmr_reg(2, 'h0), 32'h0);

    // one-shot: one event, then ENABLE reads clear
    ctl_run(4);
    ctl.ev_clear_valid = 1'b1;
    ctl.ev_clear_ctx   = 3'd4;
    ctl.ev_clear_mask  = 16'h0400;
    tick();
    ctl_leave(4, LV_WAIT, 16'h0400);
    reg_write(tmr_reg(2, 'h4), 32'd20);
    reg_write(tmr_reg(2, 'h0), 32'h0000_0C01);
    wait_state(4, CS_READY, 60, "one-shot timer 2");
    expect_reg(tmr_reg(2, 'h0), 32'h1, 32'h0, "one-shot clears ENABLE");
    ctl_run(4);
    ctl.ev_clear_valid = 1'b1;
    ctl.ev_clear_ctx   = 3'd4;
    ctl.ev_clear_mask  = 16'h0400;
    tick();
    ctl_leave(4, LV_WAIT, 16'h0400);
    tick(60);
    expect_state(4, CS_WAITING, "one-shot fires once");
  endtask

  // ===========================================================================
  // Test: abort sequences
  // ===========================================================================

  longint unsigned restart_cycle   [NUM_GROUP];
  longint unsigned rearm_cycle     [NUM_GROUP];
  longint unsigned first_cycle     [NUM_GROUP];
  int              kill_count;
  int              max_release = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < NUM_GROUP; g++) begin
        if (rearm_valid && rearm_groups[g]) rearm_cycle[g] <= cycle;
        if (abort_trace.restart_valid && abort_trace.restart_groups[g]) restart_cycle[g] <= cycle;
        if (abort_trace.first_valid && abort_trace.first_groups[g]) first_cycle[g] <= cycle;
      end
      if (abort_trace.first_valid) kill_count <= kill_count + 1;
    end
  end

  // Park and kill stay on from the first cycle to the restart
  always @(posedge clk) begin
    if (rst_n && kill.valid) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (kill.groups[dut.group_r[c]] && !sched.park[c]) begin
          fail($sformatf("context %0d of group %0d not parked during kill", c, dut.group_r[c]));
        end
        if (kill.groups[dut.group_r[c]] && sched.ready[c]) begin
          fail($sformatf("context %0d READY during kill", c));
        end
      end
    end
  end

  // The registered choices never name a parked context
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (sched.pick1_valid && sched.park[sched.pick1_ctx]) begin
        fail($sformatf("pick1 names parked context %0d", sched.pick1_ctx));
      end
      if (sched.pick2_valid && sched.park[sched.pick2_ctx]) begin
        fail($sformatf("pick2 names parked context %0d", sched.pick2_ctx));
      end
    end
  end

  task automatic request_abort(ref abort_req_t port, input int g, input abort_cause_e cause,
                               input int epoch);
    port.valid = 1'b1;
    port.group = GROUP_W'(g);
    port.epoch = EPOCH_W'(epoch);
    port.cause = cause;
  endtask

  task automatic wait_release(int g, longint unsigned requested, int limit);
    int n = 0;
    while ((rearm_cycle[g] < requested) && n < limit) begin
      tick();
      n++;
    end
  endtask

  task automatic make_ready(int c);
    if (state_of(c) == CS_WAITING || state_of(c) == CS_READY) ctx_cmd(c, 4'b0010);
    ctx_cmd(c, 4'b0001);
  endtask

  task automatic check_release(int g, longint unsigned requested, string what);
    longint unsigned span;
    span = rearm_cycle[g] - requested;
    if (rearm_cycle[g] < requested) begin
      fail($sformatf("%s: group %0d never released", what, g));
      return;
    end
    if (span > RELEASE_LIMIT)
      fail($sformatf("%s: release of group %0d took %0d cycles", what, g, span));
    if (span > max_release) max_release = int'(span);
    $display("%s: group %0d released %0d cycles after the request", what, g, span);
  endtask

  task automatic test_abort(int rounds);
    logic [31:0] data;
    longint unsigned t_req;
    int kills;

    bind_ctx(0, 5);
    bind_ctx(1, 5);
    bind_ctx(2, 6);
    bind_ctx(3, 7);
    reg_write(ctx_reg(0, 'h14), 32'h0000_0001);
    reg_write(ctx_reg(0, 'h08), 32'h0000_0200);
    reg_write(ctx_reg(0, 'h0C), 32'h0001_1000);
    for (int c = 0; c < 4; c++) ctx_cmd(c, 4'b0001);
    ctl_rearm(5, 32'd100000);
    tick(2);

    // with every acknowledge one cycle behind kill: restart at +4, re-arm at +5
    ack_delay_max = 0;
    @(negedge clk);
    request_abort(abort_dma, 7, AC_DMA, 0);
    t_req = cycle;
    tick();
    wait_release(7, t_req, 20);
    if (restart_cycle[7] - t_req != 4 || rearm_cycle[7] - t_req != 5) begin
      fail($sformatf(
           "fastest abort: restart +%0d, re-arm +%0d",
           restart_cycle[7] - t_req,
           rearm_cycle[7] - t_req
           ));
    end
    ack_delay_max = 8;

    // a plain abort from the controller with jobs outstanding
    ctl_run(0);
    ctl.issue_valid = 1'b1;
    ctl.issue_ctx   = 3'd0;
    ctl.issue_unit  = UNIT_VIT;
    tick();
    @(negedge clk);
    request_abort(abort_ctl, 5, AC_SW, 0);
    t_req = cycle;
    tick();
    // the running context's leave is ignored once it is parked
    tick(3);
    ctl_leave(0, LV_YIELD);
    wait_release(5, t_req, 80);
    expect_state(0, CS_WAITING, "abort restart");
    check_release(5, t_req, "abort");
    if (sched.busy[0] !== '0) fail("outstanding count kept over the abort");
    expect_reg(grp_reg(5, 'h0C), 32'h0007_0F03, 32'h0000_0100, "status after abort");
    expect_reg(grp_reg(5, 'h14), 32'hFFFF, 32'd1, "abort count");
    expect_reg(ctx_reg(0, 'h1C), 32'hFFFF_0000, 32'h0001_0000, "wake mask after restart");
    if (sched.restart_pc[0] !== 32'h200 || sched.restart_sp[0] !== 32'h11000)
      fail("restart PC or SP");

    // the old job completes late and is discarded
    cpl_queue[3].push_back(make_cpl(3, 0, 5, 0, CST_DONE));
    tick(4);
    if (sched.busy[0] !== '0) fail("stale completion changed the count");

    // stale epoch and duplicates are ignored
    kills = kill_count;
    request_abort(abort_ctl, 5, AC_FAULT, 0);
    request_abort(abort_dma, 6, AC_DMA, 0);
    tick();
    request_abort(abort_ctl, 6, AC_FAULT, 0);
    tick();
    request_abort(abort_dma, 6, AC_DMA, 0);
    tick(40);
    if (kill_count - kills != 1)
      fail($sformatf("%0d sequences for one fresh and three ignored requests", kill_count - kills));
    expect_reg(grp_reg(5, 'h14), 32'hFFFF, 32'd1, "stale request ignored");
    expect_reg(grp_reg(6, 'h14), 32'hFFFF, 32'd1, "duplicate requests ignored");
    expect_reg(grp_reg(6, 'h0C), 32'h0007_0000, 32'h0003_0000, "cause of the first request");

    // an abort instruction naming another group is taken whatever epoch it carries
    kills = kill_count;
    request_abort(abort_ctl, 6, AC_SW, 9);
    tick(40);
    if (kill_count - kills != 1) fail("SW abort of another group ignored");
    expect_reg(grp_reg(6, 'h14), 32'hFFFF, 32'd2, "SW abort of another group");

    // two groups presented in one cycle share one sequence; the controller's
    // request is registered, so it is sent one cycle ahead
    ack_delay_max = 12;
    kills = kill_count;
    request_abort(abort_ctl, 7, AC_FAULT, 1);
    tick();
    request_abort(abort_dma, 5, AC_DMA, 1);
    t_req = cycle;
    tick();
    tick(80);
    check_release(7, t_req, "together first");
    check_release(5, t_req, "together second");
    if (first_cycle[5] != first_cycle[7] || kill_count - kills != 1)
      fail("two groups requested in one cycle took separate sequences");
    expect_reg(grp_reg(7, 'h0C), 32'h0007_0000, 32'h0004_0000, "cause of the first group");
    expect_reg(grp_reg(5, 'h0C), 32'h0007_0000, 32'h0003_0000, "cause of the second group");

    // a bounds completion aborts its group with its epoch
    reg_read(grp_reg(6, 'h0C), data);
    make_ready(2);
    tick(2);
    ctl_run(2);
    ctl.issue_valid = 1'b1;
    ctl.issue_ctx   = 3'd2;
    ctl.issue_unit  = UNIT_CMAC1;
    tick();
    ctl_leave(2, LV_VWAIT, '0, 6'b000010);
    cpl_queue[1].push_back(make_cpl(1, 2, 6, int'(data[11:8]), CST_BOUNDS));
    t_req = cycle;
    tick(60);
    check_release(6, t_req, "bounds");
    expect_reg(grp_reg(6, 'h0C), 32'h0007_0000, 32'h0002_0000, "bounds cause");

    // random bursts of requests from every source
    for (int r = 0; r < rounds; r++) begin
      int g1 = $urandom_range(7, 5);
      int g2 = $urandom_range(7, 5);
      logic [31:0] s1;
      logic [31:0] s2;
      reg_read(grp_reg(g1, 'h0C), s1);
      reg_read(grp_reg(g2, 'h0C), s2);
      ack_delay_max = $urandom_range(20, 0);
      @(negedge clk);
      request_abort(abort_ctl, g1, AC_SW, int'(s1[11:8]));
      request_abort(abort_dma, g2, AC_DMA, int'(s2[11:8]) + $urandom_range(1, 0));
      t_req = cycle;
      tick();
      tick(90);
      check_release(g1, t_req, "burst");
    end
    $display("abort: longest release %0d cycles (limit %0d)", max_release, RELEASE_LIMIT);
  endtask

  // Every group with a context or an armed deadline fails in one cycle: 24
  // deadlines miss together while the controller and the DMA port abort two
  // more groups. Requests that arrive during that sequence take the next one.
  // Acknowledges come as late as the bound allows.
  longint unsigned accept_cycle[NUM_GROUP];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < NUM_GROUP; g++) if (dut.accepted[g]) accept_cycle[g] <= cycle;
    end
  end

  task automatic test_all();
    logic [31:0] target;
    longint unsigned seq_one;
    longint unsigned seq_two;
    int kills;
    int worst = 0;

    for (int c = 0; c < NUM_CTX; c++) begin
      bind_ctx(c, c);
      reg_write(ctx_reg(c, 'h14), 32'h0000_0001);
      ctx_cmd(c, 4'b0001);
    end
    ack_delay_max = KILL_ACK_MAX - 1;

    // one absolute deadline for groups 0 to 23
    target = now + 200;
    for (int g = 0; g < 24; g++) begin
      @(negedge clk);
      ctl.rearm_valid = 1'b1;
      ctl.rearm_group = GROUP_W'(g);
      ctl.rearm_rel   = target - now;
      tick();
    end
    // the table takes a rearm one cycle after its record
    tick();
    for (int g = 0; g < 24; g++) begin
      if (dut.grp_abs[g] !== target) fail($sformatf("all: group %0d deadline %0d", g, dut.grp_abs[g]));
    end

    // controller and DMA aborts presented in the cycle of the misses, the
    // controller's sent one cycle ahead because it is registered
    kills = kill_count;
    do @(negedge clk); while (dut.u_group.missed == '0);
    request_abort(abort_ctl, 24, AC_SW, 0);
    tick();
    if (dut.miss_set[23:0] !== 24'hFF_FFFF) fail($sformatf("all: miss set %08h", dut.miss_set));
    request_abort(abort_dma, 25, AC_DMA, 0);
    tick();

    // two more during the sequence, and a repeat for a group in it
    while (!kill.valid) tick();
    tick(3);
    request_abort(abort_ctl, 26, AC_SW, 0);
    request_abort(abort_dma, 27, AC_DMA, 0);
    tick();
    request_abort(abort_dma, 5, AC_DMA, 1);
    tick();
    tick(3 * KILL_ACK_MAX + 20);

    seq_one = first_cycle[0];
    seq_two = first_cycle[26];
    if (kill_count - kills != 2) fail($sformatf("all: %0d sequences, expected 2", kill_count - kills));
    for (int g = 0; g < 28; g++) begin
      longint unsigned span = rearm_cycle[g] - accept_cycle[g];
      if (first_cycle[g] != (g < 26 ? seq_one : seq_two))
        fail($sformatf("all: group %0d not in its sequence", g));
      if (rearm_cycle[g] < accept_cycle[g]) fail($sformatf("all: group %0d never released", g));
      else if (span > RELEASE_LIMIT) fail($sformatf("all: group %0d released after %0d cycles", g, span));
      if (int'(span) > worst) worst = int'(span);
    end
    for (int g = 0; g < 24; g++) begin
      expect_reg(grp_reg(g, 'h0C), 32'h0007_0001, 32'h0001_0000, "all: cause MISS, disarmed");
      expect_reg(grp_reg(g, 'h10), 32'hFFFF, 32'd1, "all: one miss");
      expect_reg(grp_reg(g, 'h14), 32'hFFFF, 32'd1, "all: one abort");
    end
    expect_reg(grp_reg(5, 'h14), 32'hFFFF, 32'd1, "all: repeat during the sequence ignored");
    for (int c = 0; c < NUM_CTX; c++) expect_state(c, CS_WAITING, "all: restart");
    $display("all: 26 groups in one sequence, 2 in the next, longest release %0d cycles (limit %0d)",
             worst, RELEASE_LIMIT);
  endtask

  // A context of a group with an accepted abort leaves the choices two cycles
  // after the request is presented, when it is parked at the earliest. A
  // controller request is presented one cycle after it is sent.
  task automatic test_doomed();
    bind_ctx(2, 6);
    bind_ctx(3, 7);
    ctx_cmd(2, 4'b0001);
    ctx_cmd(3, 4'b0001);
    ctl_rearm(6, 32'd5000);
    tick(4);
    if (sched.pick1_valid !== 1'b1 || sched.pick1_ctx !== 3'd2)
      fail("doomed: context 2 should rank first");
    ctl_run(3);
    tick(3);
    if (sched.run_first) fail("doomed: run_first with an earlier READY context");
    request_abort(abort_ctl, 6, AC_FAULT, 0);
    tick(3);
    if (sched.pick1_valid || !sched.run_first) begin
      fail($sformatf(
           "doomed: two cycles after the request pick1 %0d/%0d run_first %0d",
           sched.pick1_valid,
           sched.pick1_ctx,
           sched.run_first
           ));
    end
    tick(40);

    // a READY context moved into a group that is being aborted
    bind_ctx(4, 9);
    ctx_cmd(4, 4'b0001);
    ack_delay_max = KILL_ACK_MAX - 1;
    request_abort(abort_ctl, 6, AC_FAULT, 1);
    tick();
    while (!kill.valid) tick();
    bind_ctx(4, 6);
    tick(60);
    ack_delay_max = 8;
  endtask

  // ===========================================================================
  // Test: watchdog miss
  // ===========================================================================

  task automatic test_miss();
    longint unsigned t_req;
    logic [31:0] data;
    bind_ctx(3, 20);
    ctx_cmd(3, 4'b0001);
    reg_write(grp_reg(20, 'h00), 32'd40);
    reg_write(grp_reg(20, 'h1C), 32'h1);
    expect_reg(grp_reg(20, 'h0C), 32'h1, 32'h1, "armed by command");
    // a done before the deadline records slack and disarms
    ctl.done_valid = 1'b1;
    ctl.done_group = 5'd20;
    // GRP_MIN_SLACK holds the slack from the third cycle after the record
    tick(4);
    reg_read(grp_reg(20, 'h18), data);
    if ($signed(data) <= 0 || $signed(data) > 40) fail($sformatf("slack %0d", $signed(data)));
    expect_reg(grp_reg(20, 'h0C), 32'h1, 32'h0, "disarmed by done");

    // then a miss
    ctl_rearm(20, 32'd30);
    t_req = cycle + 30;
    wait_release(20, t_req, 100);
    expect_state(3, CS_WAITING, "miss restart");
    tick(2);
    expect_reg(grp_reg(20, 'h10), 32'hFFFF, 32'd1, "miss count");
    expect_reg(grp_reg(20, 'h0C), 32'h0007_0001, 32'h0001_0000, "miss cause, disarmed");
    check_release(20, t_req, "miss");

    // the detect event arms a group at detect time + relative deadline
    reg_write(grp_reg(21, 'h00), 32'd5000);
    @(negedge clk);
    dfe_ev[0].valid = 1'b1;
    dfe_ev[0].group = 5'd21;
    dfe_ev[0].ev    = EV_DETECT0;
    data = now;
    tick(3);
    expect_reg(grp_reg(21, 'h08), 32'hFFFF_FFFF, data + 32'd5000, "detect arm");
  endtask

  // ===========================================================================
  // Test: first cycle in which a read sees a done, rearm or detect
  // ===========================================================================

  localparam logic [31:0] SLACK_RESET = 32'h7FFF_FFFF;
  localparam int unsigned OFF_DEADLINE = 'h00;
  localparam int unsigned OFF_ABS = 'h08;
  localparam int unsigned OFF_STATUS = 'h0C;
  localparam int unsigned OFF_MIN_SLACK = 'h18;
  localparam int unsigned ARM_SEEN = 2;
  localparam int unsigned SLACK_SEEN = 3;
  localparam int unsigned SWEEP_LAST = 5;
  localparam int GROUP_A = 4;
  localparam int GROUP_B = 5;
  localparam int GROUP_C = 6;

  typedef enum int {
    REC_DONE,
    REC_REARM,
    REC_DETECT
  } record_e;

  // The record is sent in cycle 0 and one group register is read in every
  // cycle from 0 to SWEEP_LAST, back to back on the register port. The read of
  // cycle k is answered in cycle k + 1.
  task automatic sweep_read(input record_e kind, input int rec_group, input logic [31:0] rel,
                            input int read_group, input int off, input logic [31:0] mask,
                            input logic [31:0] value_before, input logic [31:0] value_after,
                            input int unsigned seen, input string what);
    logic [31:0] expected;
    case (kind)
      REC_DONE: begin
        ctl.done_valid = 1'b1;
        ctl.done_group = GROUP_W'(rec_group);
        m_armed[rec_group] = 1'b0;
      end
      REC_REARM: begin
        ctl.rearm_valid = 1'b1;
        ctl.rearm_group = GROUP_W'(rec_group);
        ctl.rearm_rel = rel;
        m_armed[rec_group] = 1'b1;
        m_abs[rec_group] = now + rel;
      end
      default: begin
        dfe_ev[0].valid = 1'b1;
        dfe_ev[0].group = GROUP_W'(rec_group);
        dfe_ev[0].ev    = EV_DETECT0;
        m_armed[rec_group] = 1'b1;
        m_abs[rec_group] = now + rel;
      end
    endcase
    reg_req.valid  = 1'b1;
    reg_req.write  = 1'b0;
    reg_req.addr   = grp_reg(read_group, off);
    reg_req.strobe = 4'hF;
    reg_req.wdata  = '0;

    for (int unsigned k = 0; k <= SWEEP_LAST; k++) begin
      @(posedge clk);
      @(negedge clk);
      ctl    = '0;
      dfe_ev = '0;
      if (k == SWEEP_LAST) reg_req = '0;
      expected = (k >= seen) ? value_after : value_before;
      if (!reg_rsp.rvalid || reg_rsp.err) begin
        fail($sformatf("%s: read in cycle %0d after the record not answered", what, k));
      end else if ((reg_rsp.rdata & mask) !== (expected & mask)) begin
        fail($sformatf(
             "%s: read in cycle %0d after the record gives 0x%08h, expected 0x%08h",
             what,
             k,
             reg_rsp.rdata & mask,
             expected & mask
             ));
      end
    end
    tick();
  endtask

  task automatic test_slack();
    logic [31:0] abs_old;
    logic [31:0] slack_first;
    logic [31:0] slack_small;
    logic [31:0] slack_smaller;
    logic [31:0] slack_other;

    // rearm seen in ARMED and GRP_ABS two cycles after the record
    sweep_read(REC_REARM, GROUP_A, 32'd5000, GROUP_A, OFF_STATUS, 32'h1, 32'h0, 32'h1, ARM_SEEN,
               "rearm, ARMED");
    abs_old = m_abs[GROUP_A];
    sweep_read(REC_REARM, GROUP_A, 32'd5000, GROUP_A, OFF_ABS, 32'hFFFF_FFFF, abs_old,
               now + 32'd5000, ARM_SEEN, "rearm, GRP_ABS");

    // first done of the group, slack seen three cycles after the record
    tick(20);
    slack_first = m_abs[GROUP_A] - now;
    sweep_read(REC_DONE, GROUP_A, '0, GROUP_A, OFF_MIN_SLACK, 32'hFFFF_FFFF, SLACK_RESET,
               slack_first, SLACK_SEEN, "first done, GRP_MIN_SLACK");
    expect_reg(grp_reg(GROUP_A, OFF_STATUS), 32'h1, 32'h0, "first done, disarmed");

    // a larger slack leaves the minimum
    ctl_rearm(GROUP_A, 32'd6000);
    tick(20);
    if ($signed(m_abs[GROUP_A] - now) <= $signed(slack_first)) fail("larger slack not larger");
    sweep_read(REC_DONE, GROUP_A, '0, GROUP_A, OFF_MIN_SLACK, 32'hFFFF_FFFF, slack_first,
               slack_first, SLACK_SEEN, "larger slack, GRP_MIN_SLACK");

    // done seen in ARMED two cycles after the record, then a smaller slack
    ctl_rearm(GROUP_A, 32'd100);
    tick(30);
    slack_small = m_abs[GROUP_A] - now;
    sweep_read(REC_DONE, GROUP_A, '0, GROUP_A, OFF_STATUS, 32'h1, 32'h1, 32'h0, ARM_SEEN,
               "done, ARMED");
    expect_reg(grp_reg(GROUP_A, OFF_MIN_SLACK), 32'hFFFF_FFFF, slack_small,
               "smaller slack recorded");

    // the same with the sweep on the slack
    ctl_rearm(GROUP_A, 32'd60);
    tick(25);
    slack_smaller = m_abs[GROUP_A] - now;
    if ($signed(slack_smaller) >= $signed(slack_small)) fail("smaller slack not smaller");
    sweep_read(REC_DONE, GROUP_A, '0, GROUP_A, OFF_MIN_SLACK, 32'hFFFF_FFFF, slack_small,
               slack_smaller, SLACK_SEEN, "smaller slack, GRP_MIN_SLACK");

    // a done of another group leaves this group's minimum
    ctl_rearm(GROUP_B, 32'd50);
    tick(10);
    slack_other = m_abs[GROUP_B] - now;
    sweep_read(REC_DONE, GROUP_B, '0, GROUP_A, OFF_MIN_SLACK, 32'hFFFF_FFFF, slack_smaller,
               slack_smaller, SLACK_SEEN, "done of another group");
    expect_reg(grp_reg(GROUP_B, OFF_MIN_SLACK), 32'hFFFF_FFFF, slack_other, "other group slack");

    // a done exactly at the deadline records zero
    ctl_rearm(GROUP_C, 32'd12);
    tick(10);
    if (m_abs[GROUP_C] != now) fail("zero-slack done not at the deadline");
    sweep_read(REC_DONE, GROUP_C, '0, GROUP_C, OFF_MIN_SLACK, 32'hFFFF_FFFF, SLACK_RESET, 32'd0,
               SLACK_SEEN, "zero slack, GRP_MIN_SLACK");

    // a detect arms its group two cycles after the post
    reg_write(grp_reg(GROUP_C, OFF_DEADLINE), 32'd3000);
    sweep_read(REC_DETECT, GROUP_C, 32'd3000, GROUP_C, OFF_ABS, 32'hFFFF_FFFF, m_abs[GROUP_C],
               now + 32'd3000, ARM_SEEN, "detect, GRP_ABS");
    expect_reg(grp_reg(GROUP_C, OFF_STATUS), 32'h1, 32'h1, "detect, ARMED");
  endtask

  // ===========================================================================
  // Test: halt, resume, step and cycle counters
  // ===========================================================================

  task automatic test_debug();
    logic [31:0] c0;
    logic [31:0] c1;
    bind_ctx(6, 2);
    ctx_cmd(6, 4'b0001);
    ctl_run(6);
    reg_read(ctx_reg(6, 'h18), c0);
    tick(20);
    reg_read(ctx_reg(6, 'h18), c1);
    if (c1 - c0 < 20) fail($sformatf("cycle counter advanced %0d", c1 - c0));
    ctx_cmd(6, 4'b0010);
    if (!sched.halt_req[6]) fail("halt_req not raised for the running context");
    ctl_leave(6, LV_YIELD);
    expect_state(6, CS_HALTED, "halt at leave");
    ctx_cmd(6, 4'b1000);
    expect_state(6, CS_READY, "step");
    if (!sched.step[6]) fail("step not raised");
    ctl_run(6);
    ctl_leave(6, LV_HALT);
    expect_state(6, CS_HALTED, "halted after one step");
    ctx_cmd(6, 4'b0100);
    expect_state(6, CS_READY, "resume");
    ctx_cmd(6, 4'b0010);
    expect_state(6, CS_HALTED, "halt of a READY context");

    // a fault parks the context until its abort restarts it, and raises FAULT
    bind_ctx(5, 8);
    ctx_cmd(5, 4'b0001);
    tick(2);
    ctl_run(5);
    fork
      begin
        ctl.leave_valid = 1'b1;
        ctl.leave_ctx   = 3'd5;
        ctl.leave_kind  = LV_FAULT;
        request_abort(abort_ctl, 8, AC_FAULT, 0);
        tick();
      end
      begin
        bit seen_fault = 1'b0;
        repeat (4) begin
          @(posedge clk);
          if (irq_set[IRQ_FAULT]) seen_fault = 1'b1;
        end
        if (!seen_fault) fail("FAULT interrupt pulse missing");
      end
    join
    expect_state(5, CS_WAITING, "fault leave");
    tick(60);
    expect_reg(grp_reg(8, 'h0C), 32'h0007_0000, 32'h0004_0000, "fault cause");
    expect_reg(ctx_reg(5, 'h20), 32'hF, 32'(FC_ILLEGAL), "fault record readable");
    expect_reg(ctx_reg(5, 'h24), 32'hFFFF_FFFF, 32'h105, "fault PC readable");
  endtask

  // ===========================================================================
  // Test: RESUME with a halt pending
  // ===========================================================================

  task automatic test_resume();
    logic [31:0] data;
    logic        err;
    bit          seen_debug = 1'b0;

    bind_ctx(4, 3);
    ctx_cmd(4, 4'b0001);
    ctl_run(4);
    expect_state(4, CS_RUNNING, "resume: run");

    // a withdrawn halt leaves the context running, and its next leave is plain
    ctx_cmd(4, 4'b0010);
    if (!sched.halt_req[4]) fail("resume: HALT did not set HALT_PENDING");
    ctx_cmd(4, 4'b0100);
    if (sched.halt_req[4]) fail("resume: HALT_PENDING still set after RESUME");
    expect_state(4, CS_RUNNING, "resume: runs on");
    expect_reg(ctx_reg(4, 'h04), 32'h17, 32'h02, "resume: status RUNNING, no HALT_PENDING");
    ctl_leave(4, LV_YIELD);
    expect_state(4, CS_READY, "resume: yield after the withdrawn halt");

    // the controller leaves for the halt in the cycle in which RESUME arrives
    ctl_run(4);
    ctx_cmd(4, 4'b0010);
    fork
      begin
        ctl.leave_valid = 1'b1;
        ctl.leave_ctx   = 3'd4;
        ctl.leave_kind  = LV_HALT;
        reg_access(1'b1, ctx_reg(4, 'h00), 32'h4, 4'hF, data, err);
        if (err) fail("resume: RESUME write answered with an error");
      end
      begin
        repeat (4) begin
          @(posedge clk);
          if (irq_set[IRQ_DEBUG]) seen_debug = 1'b1;
        end
      end
    join
    expect_state(4, CS_READY, "resume: halt leave in the cycle of RESUME");
    if (sched.halt_req[4]) fail("resume: HALT_PENDING left after the race");
    if (seen_debug) fail("resume: DEBUG raised for a withdrawn halt");

    // HALT and RESUME in one write, applied in order
    ctx_cmd(4, 4'b0110);
    expect_state(4, CS_READY, "resume: HALT then RESUME of a READY context");
    ctl_run(4);
    ctx_cmd(4, 4'b0110);
    expect_state(4, CS_RUNNING, "resume: HALT then RESUME of a RUNNING context");
    if (sched.halt_req[4]) fail("resume: HALT_PENDING left by HALT then RESUME");

    // STEP does not withdraw a pending halt
    ctx_cmd(4, 4'b0010);
    ctx_cmd(4, 4'b1000);
    if (!sched.halt_req[4]) fail("resume: STEP withdrew the pending halt");
    ctl_leave(4, LV_YIELD);
    expect_state(4, CS_HALTED, "resume: pending halt taken after STEP");
    ctx_cmd(4, 4'b0100);
    expect_state(4, CS_READY, "resume: RESUME of the HALTED context");
    $display("resume: pending halt withdrawn, race with the halt leave, order within one write");
  endtask

  // ===========================================================================
  // Test: reset in mid-operation and access in the first cycle after reset
  // ===========================================================================

  task automatic test_reset();
    logic [31:0] data;
    logic        err;
    for (int c = 0; c < NUM_CTX; c++) begin
      bind_ctx(c, c);
      ctx_cmd(c, 4'b0001);
    end
    ctl_rearm(1, 32'd500);
    ctl_run(0);
    ctl.issue_valid = 1'b1;
    ctl.issue_ctx   = 3'd0;
    ctl.issue_unit  = UNIT_CMAC0;
    tick();
    ctl.issue_valid = 1'b1;
    ctl.issue_ctx   = 3'd1;
    ctl.issue_unit  = UNIT_CALU;
    tick();
    request_abort(abort_ctl, 0, AC_SW, 0);
    cpl_queue[0].push_back(make_cpl(0, 0, 0, 0, CST_DONE));
    tick(3);
    if (!kill.valid) fail("abort did not start before the reset");
    cpl_queue[2].push_back(make_cpl(2, 1, 1, 0, CST_DONE));

    // reset just after the edge at which a completion is forwarded
    for (int n = 0; n < 10 && !fwd_valid; n++) begin
      @(posedge clk);
      #1;
    end
    if (!fwd_valid) fail("no completion forwarded before the reset");
    if (!kill.valid) fail("abort did not start before the reset");
    rst_n = 1'b0;
    #1;
    if (fwd_valid || kill.valid || sched.restart !== '0)
      fail("handshake output up in the cycle reset is sampled");

    // reset while kill, a completion and an armed deadline are live
    @(negedge clk);
    rst_n = 1'b0;
    cpl_queue[2].push_back(make_cpl(2, 1, 1, 0, CST_DONE));
    repeat (3) begin
      @(posedge clk);
      #1;
      if (cpl_ready !== '0) fail("completion taken in reset");
      if (reg_rsp.ready) fail("register port ready in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) m_group[c] = 0;

    // first cycle after reset: register access is taken
    reg_access(1'b0, ctx_reg(0, 'h04), '0, 4'hF, data, err);
    if (err || data[2:0] !== CS_IDLE)
      fail($sformatf("first access after reset: err %0d data 0x%08h", err, data));
    if (kill.valid || sched.ready !== '0 || sched.park !== '0) fail("state kept over reset");
    expect_reg(grp_reg(1, 'h0C), 32'hFFFF_FFFF, 32'h0, "group status after reset");
    expect_reg(grp_reg(1, 'h18), 32'hFFFF_FFFF, 32'h7FFF_FFFF, "min slack after reset");
    cpl_queue[2].delete();

    // and the block works again
    bind_ctx(0, 4);
    ctx_cmd(0, 4'b0001);
    tick(3);
    if (sched.pick1_valid !== 1'b1 || sched.pick1_ctx !== 3'd0) fail("pick after reset");
  endtask

  // ===========================================================================
  // Test: random controller traffic against a context reference model
  // ===========================================================================

  // Reference of the context rules, stepped at every rising edge from the
  // inputs of that cycle. Aborts are left out here.
  ctx_state_e        r_state         [NUM_CTX];
  logic       [15:0] r_mask          [NUM_CTX];
  logic       [ 5:0] r_units         [NUM_CTX];
  bit                r_on_units      [NUM_CTX];
  logic       [15:0] r_pending       [NUM_CTX];
  int                r_jobs          [NUM_CTX] [NUM_UNIT];
  bit                r_halt          [NUM_CTX];
  bit                r_step          [NUM_CTX];
  bit                model_on = 1'b0;
  cpl_t              fwd_expect      [      $];

  task automatic model_clear();
    for (int c = 0; c < NUM_CTX; c++) begin
      r_state[c]    = CS_IDLE;
      r_mask[c]     = '0;
      r_units[c]    = '0;
      r_on_units[c] = 1'b0;
      r_pending[c]  = '0;
      r_halt[c]     = 1'b0;
      r_step[c]     = 1'b0;
      for (int u = 0; u < NUM_UNIT; u++) r_jobs[c][u] = 0;
    end
    fwd_expect.delete();
  endtask

  function automatic int taken_unit();
    for (int u = 0; u < NUM_UNIT; u++) if (cpl_valid[u]) return u;
    return -1;
  endfunction

  task automatic model_step();
    int                take_u = taken_unit();
    bit                retry;
    bit                any_mem = 1'b0;
    ctx_state_e        next_state            [NUM_CTX];
    logic       [15:0] next_pending          [NUM_CTX];
    for (int b = 0; b < NUM_BANK; b++) any_mem |= mem_ev[b].valid;
    retry = (dut.tick_r == '0) || (take_u >= 0) || any_mem;
    if (take_u >= 0) fwd_expect.push_back(cpl[take_u]);
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_state_e st = r_state[c];
      logic [3:0] ctrl = '0;
      bit to_halt = 1'b0;
      bit withdraw;
      bit leave_halt;
      bit restart = 1'b0;
      logic [15:0] set = '0;
      logic [15:0] clear = '0;
      if (reg_req.valid && reg_req.write && reg_req.addr == ctx_reg(c, 'h00))
        ctrl = reg_req.wdata[3:0];
      // RESUME withdraws a halt request that is still pending
      withdraw = ctrl[2] && r_halt[c];
      leave_halt = 1'b0;
      if (ctl.leave_valid && ctl.leave_ctx == CTX_W'(c) && st == CS_RUNNING &&
          ctl.leave_kind == LV_FAULT) begin
        // a fault is never halted and is woken only by the abort restart
        st            = CS_WAITING;
        r_mask[c]     = '0;
        r_on_units[c] = 1'b0;
      end else if (ctl.leave_valid && ctl.leave_ctx == CTX_W'(c) && st == CS_RUNNING) begin
        if (r_step[c] || (ctl.leave_kind == LV_HALT && ctl.bp_hit)) leave_halt = 1'b1;
        else if (!withdraw && (r_halt[c] || ctl.leave_kind == LV_HALT)) leave_halt = 1'b1;
        if (leave_halt) to_halt = 1'b1;
        else if (ctl.leave_kind == LV_YIELD || ctl.leave_kind == LV_HALT) st = CS_READY;
        else if (ctl.leave_kind == LV_VWAIT) begin
          st            = CS_WAITING;
          r_units[c]    = ctl.leave_units;
          r_on_units[c] = 1'b1;
        end else begin
          st            = CS_WAITING;
          r_mask[c]     = ctl.leave_mask;
          r_on_units[c] = 1'b0;
        end
      end
      if (ctl.run_valid && ctl.run_ctx == CTX_W'(c) && st == CS_READY) st = CS_RUNNING;
      if (ctrl[0] && (st == CS_IDLE || st == CS_HALTED)) begin
        st      = CS_READY;
        restart = 1'b1;
        to_halt = 1'b0;
      end
      if (ctrl[1]) begin
        if (st == CS_READY || st == CS_WAITING) to_halt = 1'b1;
        else if (st == CS_RUNNING) r_halt[c] = 1'b1;
      end
      if (to_halt) begin
        st        = CS_HALTED;
        r_halt[c] = 1'b0;
        r_step[c] = 1'b0;
      end
      // the bits act in register-map order, so STEP after RESUME finds READY
      if ((ctrl[2] || ctrl[3]) && st == CS_HALTED && !leave_halt) begin
        st        = CS_READY;
        r_step[c] = ctrl[3] && !ctrl[2];
      end else if (ctrl[2]) begin
        r_halt[c] = 1'b0;
      end
      if (r_state[c] == CS_WAITING && st == CS_WAITING) begin
        bit wake;
        if (r_on_units[c]) begin
          wake = 1'b1;
          for (int u = 0; u < NUM_UNIT; u++) if (r_units[c][u] && r_jobs[c][u] != 0) wake = 1'b0;
        end else begin
          wake = (r_pending[c] & r_mask[c]) != 0;
        end
        if (wake) st = CS_READY;
      end
      next_state[c] = st;

      // events
      for (int d = 0; d < 2 * NUM_CHAN; d++)
      if (dfe_ev[d].valid && dfe_ev[d].group == GROUP_W'(m_group[c])) set[dfe_ev[d].ev] = 1'b1;
      for (int b = 0; b < NUM_BANK; b++)
      if (mem_ev[b].valid && mem_ev[b].group == GROUP_W'(m_group[c])) set[mem_ev[b].ev] = 1'b1;
      if (take_u >= 0 && cpl[take_u].ctx == CTX_W'(c)) begin
        set[EV_JOB] = 1'b1;
        if (take_u == UNIT_DMA) set[EV_DMA] = 1'b1;
      end
      if ((ctl.post_valid && ctl.post_ctx == CTX_W'(c)) || post_mask[c]) set[EV_SW] = 1'b1;
      if (retry) set[EV_RETRY] = 1'b1;
      if (ctl.ev_clear_valid && ctl.ev_clear_ctx == CTX_W'(c)) clear = ctl.ev_clear_mask;
      next_pending[c] = restart ? '0 : ((r_pending[c] & ~clear) | set);

      // outstanding jobs
      if (ctl.issue_valid && ctl.issue_ctx == CTX_W'(c)) r_jobs[c][ctl.issue_unit]++;
      if (take_u >= 0 && cpl[take_u].ctx == CTX_W'(c)) r_jobs[c][take_u]--;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      r_state[c]   = next_state[c];
      r_pending[c] = next_pending[c];
    end
  endtask

  always @(posedge clk) begin
    if (model_on && rst_n) model_step();
  end

  // forwarded completions in order, one cycle after they are taken
  always @(negedge clk) begin
    if (model_on && rst_n && fwd_valid) begin
      if (fwd_expect.size() == 0) fail("forwarded completion not expected");
      else begin
        automatic cpl_t want = fwd_expect.pop_front();
        if (fwd !== want) fail($sformatf("forwarded completion %p, expected %p", fwd, want));
      end
    end
  end

  task automatic model_compare(string when);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (dut.u_ctx.state_v[c] !== r_state[c])
        fail($sformatf(
             "%s: context %0d state %s, reference %s",
             when,
             c,
             dut.u_ctx.state_v[c].name(),
             r_state[c].name()
             ));
      if (dut.u_ctx.pending_r[c] !== r_pending[c])
        fail($sformatf(
             "%s: context %0d pending %h, reference %h", when, c, dut.u_ctx.pending_r[c], r_pending[c]));
      if (dut.halt_pend_r[c] !== r_halt[c] || dut.step_r[c] !== r_step[c])
        fail($sformatf("%s: context %0d halt/step", when, c));
      for (int u = 0; u < NUM_UNIT; u++) begin
        if (32'(dut.u_ctx.jobs_r[c][u]) !== r_jobs[c][u])
          fail($sformatf(
               "%s: context %0d unit %0d jobs %0d, reference %0d",
               when,
               c,
               u,
               dut.u_ctx.jobs_r[c][u],
               r_jobs[c][u]
               ));
      end
      if (sched.ready[c] !== (r_state[c] == CS_READY)) fail($sformatf("%s: ready[%0d]", when, c));
    end
  endtask

  task automatic test_traffic(int cycles);
    int outstanding[NUM_UNIT][$];
    int stats_runs = 0;
    int stats_wakes = 0;
    int unsigned reset_cycles;
    bit at_edge;

    // The reset lasts +reset_cycles edges (two by default). With
    // +reset_at_edge it is driven just after the rising edge, as a reset flop
    // drives it, instead of at the falling edge.
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 2;
    at_edge = $test$plusargs("reset_at_edge");
    for (int c = 0; c < NUM_CTX; c++) bind_ctx(c, c % 4 + 10);
    for (int c = 0; c < NUM_CTX; c++) ctx_cmd(c, 4'b0001);
    tick(2);
    model_clear();
    for (int c = 0; c < NUM_CTX; c++) r_state[c] = CS_READY;
    for (int c = 0; c < NUM_CTX; c++) r_pending[c] = dut.u_ctx.pending_r[c];
    model_on = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      int running = -1;
      int ready_list[$];
      @(negedge clk);
      idle_inputs();
      model_compare($sformatf("cycle %0d", n));
      if (errors > 20) break;

      // reset under traffic halfway
      if (n == cycles / 2) begin
        model_on = 1'b0;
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
        rst_n = 1'b1;
        for (int u = 0; u < NUM_UNIT; u++) outstanding[u].delete();
        for (int c = 0; c < NUM_CTX; c++) m_group[c] = 0;
        for (int c = 0; c < NUM_CTX; c++) bind_ctx(c, c % 4 + 10);
        for (int c = 0; c < NUM_CTX; c++) ctx_cmd(c, 4'b0001);
        tick(2);
        model_clear();
        for (int c = 0; c < NUM_CTX; c++) begin
          r_state[c]   = CS_READY;
          r_pending[c] = dut.u_ctx.pending_r[c];
        end
        @(negedge clk);
        model_on = 1'b1;
        continue;
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        if (r_state[c] == CS_RUNNING) running = c;
        if (r_state[c] == CS_READY) ready_list.push_back(c);
      end

      // controller stand-in
      if (running >= 0) begin
        case ($urandom_range(
            9, 0
        ))
          0, 1: begin
            ctl.leave_valid = 1'b1;
            ctl.leave_ctx   = CTX_W'(running);
            case ($urandom_range(
                19, 0
            ))
              0, 1, 2, 3, 4, 5, 6, 7: ctl.leave_kind = LV_YIELD;
              8, 9, 10, 11, 12:       ctl.leave_kind = LV_WAIT;
              13, 14, 15:             ctl.leave_kind = LV_VWAIT;
              16, 17:                 ctl.leave_kind = LV_RETRY;
              default:                ctl.leave_kind = LV_HALT;
            endcase
            ctl.leave_mask = 16'(1 << $urandom_range(15, 0)) |
                ($urandom_range(1, 0) ? 16'h8000 : 16'h0);
            ctl.leave_units = 6'($urandom_range(63, 0));
            if (ready_list.size() != 0 && $urandom_range(1, 0) == 0) begin
              ctl.run_valid = 1'b1;
              ctl.run_ctx   = CTX_W'(ready_list[$urandom_range(ready_list.size()-1, 0)]);
              stats_runs++;
            end
          end
          2, 3: begin
            int u = $urandom_range(NUM_UNIT - 1, 0);
            if (r_jobs[running][u] < 12) begin
              ctl.issue_valid = 1'b1;
              ctl.issue_ctx   = CTX_W'(running);
              ctl.issue_unit  = unit_e'(u);
              outstanding[u].push_back(running);
            end
          end
          4: begin
            ctl.ev_clear_valid = 1'b1;
            ctl.ev_clear_ctx   = CTX_W'(running);
            ctl.ev_clear_mask  = 16'($urandom);
          end
          default: ;
        endcase
      end else if (ready_list.size() != 0 && $urandom_range(1, 0) == 0) begin
        ctl.run_valid = 1'b1;
        ctl.run_ctx   = CTX_W'(ready_list[$urandom_range(ready_list.size()-1, 0)]);
        stats_runs++;
      end

      // event sources
      if ($urandom_range(7, 0) == 0) begin
        ctl.post_valid = 1'b1;
        ctl.post_ctx   = CTX_W'($urandom_range(NUM_CTX - 1, 0));
      end
      if ($urandom_range(15, 0) == 0) post_mask = 8'($urandom);
      if ($urandom_range(7, 0) == 0) begin
        int d = $urandom_range(2 * NUM_CHAN - 1, 0);
        dfe_ev[d].valid = 1'b1;
        dfe_ev[d].group = GROUP_W'($urandom_range(13, 10));
        dfe_ev[d].ev    = (d % 2 == 0) ? EV_WMARK0 : EV_WMARK1;
      end
      if ($urandom_range(15, 0) == 0) begin
        int b = $urandom_range(NUM_BANK - 1, 0);
        mem_ev[b].valid = 1'b1;
        mem_ev[b].group = GROUP_W'($urandom_range(13, 10));
        mem_ev[b].ev    = EV_BANK;
      end

      // completions of issued jobs, any order between units
      for (int u = 0; u < NUM_UNIT; u++) begin
        if (outstanding[u].size() != 0 && cpl_queue[u].size() < 2 && $urandom_range(
                5, 0
            ) == 0) begin
          int c = outstanding[u].pop_front();
          cpl_queue[u].push_back(make_cpl(u, c, m_group[c], 0, CST_DONE));
        end
      end

      // run control now and then
      if ($urandom_range(7, 0) == 0) begin
        reg_req.valid  = 1'b1;
        reg_req.write  = 1'b1;
        reg_req.strobe = 4'hF;
        reg_req.addr   = ctx_reg($urandom_range(NUM_CTX - 1, 0), 'h00);
        case ($urandom_range(
            7, 0
        ))
          0:       reg_req.wdata = 32'h1;
          1:       reg_req.wdata = 32'h2;
          2:       reg_req.wdata = 32'h8;
          3:       reg_req.wdata = 32'($urandom_range(15, 0));
          default: reg_req.wdata = 32'h4;
        endcase
      end
    end
    @(negedge clk);
    idle_inputs();
    model_on = 1'b0;
    $display("traffic: %0d cycles, %0d runs", cycles, stats_runs);
  endtask

  // ===========================================================================
  // Test: aborts in the middle of controller traffic
  // ===========================================================================

  // Job counts are followed here with the epoch rule: a completion counts only
  // when its epoch is the group's epoch in the cycle it is taken.
  int c_jobs           [  NUM_CTX] [NUM_UNIT];
  int c_epoch          [NUM_GROUP];
  bit chaos_on = 1'b0;
  int chaos_first      [NUM_GROUP];
  int chaos_worst = 0;
  int chaos_aborts = 0;

  always @(posedge clk) begin
    if (chaos_on && rst_n) begin
      automatic int take_u = taken_unit();
      if (take_u >= 0) begin
        automatic cpl_t rec = cpl[take_u];
        if (rec.epoch == EPOCH_W'(c_epoch[rec.group]) &&
            !(dut.abort_first.valid && dut.abort_first.groups[rec.group])) begin
          c_jobs[rec.ctx][take_u]--;
        end
      end
      if (ctl.issue_valid) c_jobs[ctl.issue_ctx][ctl.issue_unit]++;
      for (int g = 0; g < NUM_GROUP; g++) begin
        if (dut.abort_first.valid && dut.abort_first.groups[g]) begin
          c_epoch[g] = (c_epoch[g] + 1) % 16;
          chaos_first[g] = int'(cycle);
        end
      end
      if (dut.abort_restart.valid) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          if (dut.abort_restart.groups[m_group[c]]) begin
            for (int u = 0; u < NUM_UNIT; u++) c_jobs[c][u] = 0;
          end
        end
      end
      for (int g = 0; g < NUM_GROUP; g++) begin
        if (rearm_valid && rearm_groups[g]) begin
          automatic int span = int'(cycle) - chaos_first[g];
          chaos_aborts++;
          if (span > chaos_worst) chaos_worst = span;
        end
      end
    end
  end

  task automatic test_chaos(int cycles);
    int outstanding_ctx  [NUM_UNIT][$];
    int outstanding_epoch[NUM_UNIT][$];
    int running = -1;
    for (int c = 0; c < NUM_CTX; c++) begin
      bind_ctx(c, c % 3 + 16);
      reg_write(ctx_reg(c, 'h14), 32'h0000_0080);
      ctx_cmd(c, 4'b0001);
    end
    for (int g = 0; g < NUM_GROUP; g++) c_epoch[g] = 0;
    for (int c = 0; c < NUM_CTX; c++) for (int u = 0; u < NUM_UNIT; u++) c_jobs[c][u] = 0;
    ack_delay_max = 12;
    tick(2);
    chaos_on = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      int ready_list[$];
      @(negedge clk);
      idle_inputs();

      // checks of the cycle just ended
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int u = 0; u < NUM_UNIT; u++) begin
          if (32'(dut.u_ctx.jobs_r[c][u]) !== c_jobs[c][u]) begin
            fail($sformatf(
                 "chaos cycle %0d: context %0d unit %0d jobs %0d, expected %0d",
                 n,
                 c,
                 u,
                 dut.u_ctx.jobs_r[c][u],
                 c_jobs[c][u]
                 ));
            c_jobs[c][u] = int'(dut.u_ctx.jobs_r[c][u]);
          end
        end
        if (sched.park[c] && (sched.ready[c] || dut.u_ctx.state_v[c] == CS_RUNNING) &&
            !(dut.abort_first.valid)) begin
          fail($sformatf("chaos cycle %0d: parked context %0d is %s", n, c, dut.u_ctx.state_v[c].name()));
        end
        if (sched.restart[c] && dut.u_ctx.state_v[c] == CS_WAITING) begin
          if (dut.u_ctx.wait_mask_v[c] !== 16'h0080 || dut.u_ctx.pending_r[c] !== '0 || sched.busy[c] !== '0) begin
            fail($sformatf(
                 "chaos cycle %0d: context %0d restarted with mask %h pending %h busy %b",
                 n,
                 c,
                 dut.u_ctx.wait_mask_v[c],
                 dut.u_ctx.pending_r[c],
                 sched.busy[c]
                 ));
          end
        end
      end

      // a record taken in the first cycle of its group's abort counts as old
      if (fwd_valid && fwd.epoch !== EPOCH_W'(c_epoch[fwd.group]) &&
          int'(cycle) - chaos_first[fwd.group] > 2) begin
        fail($sformatf("chaos cycle %0d: forwarded completion of an old epoch", n));
      end
      if (errors > 20) break;

      // the controller stops issuing for a parked context
      if (running >= 0 && (dut.u_ctx.state_v[running] != CS_RUNNING || sched.park[running])) running = -1;
      for (int c = 0; c < NUM_CTX; c++) if (sched.ready[c]) ready_list.push_back(c);

      if (running >= 0) begin
        case ($urandom_range(
            5, 0
        ))
          0: begin
            ctl.leave_valid = 1'b1;
            ctl.leave_ctx   = CTX_W'(running);
            ctl.leave_kind  = ($urandom_range(1, 0) == 0) ? LV_YIELD : LV_WAIT;
            ctl.leave_mask  = 16'h8080;
            running         = -1;
          end
          1, 2, 3: begin
            int u = $urandom_range(NUM_UNIT - 1, 0);
            if (c_jobs[running][u] < 10) begin
              ctl.issue_valid = 1'b1;
              ctl.issue_ctx   = CTX_W'(running);
              ctl.issue_unit  = unit_e'(u);
              outstanding_ctx[u].push_back(running);
              outstanding_epoch[u].push_back(c_epoch[m_group[running]]);
            end
          end
          default: ;
        endcase
      end
      if (running < 0 && !ctl.leave_valid && ready_list.size() != 0) begin
        running       = ready_list[$urandom_range(ready_list.size()-1, 0)];
        ctl.run_valid = 1'b1;
        ctl.run_ctx   = CTX_W'(running);
      end

      // completions, late ones of aborted groups included
      for (int u = 0; u < NUM_UNIT; u++) begin
        if (outstanding_ctx[u].size() != 0 && cpl_queue[u].size() < 2 && $urandom_range(
                3, 0
            ) == 0) begin
          int c = outstanding_ctx[u].pop_front();
          int e = outstanding_epoch[u].pop_front();
          cpl_queue[u].push_back(make_cpl(u, c, m_group[c], e, CST_DONE));
        end
      end

      // wake contexts and fire aborts from every source
      if ($urandom_range(3, 0) == 0) post_mask = 8'($urandom);
      if ($urandom_range(39, 0) == 0) begin
        int g = $urandom_range(18, 16);
        if ($urandom_range(1, 0) == 0) request_abort(abort_ctl, g, AC_FAULT, c_epoch[g]);
        else request_abort(abort_dma, g, AC_DMA, c_epoch[g] - $urandom_range(1, 0));
      end
    end
    @(negedge clk);
    idle_inputs();
    tick(100);
    chaos_on = 1'b0;
    if (chaos_worst > int'(RELEASE_LIMIT))
      fail($sformatf("chaos: first to re-arm took %0d cycles", chaos_worst));
    $display("chaos: %0d cycles, %0d aborts, longest first-to-re-arm %0d cycles", cycles,
             chaos_aborts, chaos_worst);
  endtask

  // ===========================================================================
  // Test: controller records registered at the boundary
  // ===========================================================================

  // Drive a run of context c in the cycle in which a CTX_CTRL write of bits
  // to it takes effect, and count DEBUG pulses over the next cycles.
  task automatic run_with_cmd(int c, logic [3:0] bits, output bit seen_debug);
    logic [31:0] data;
    logic        err;
    seen_debug = 1'b0;
    fork
      begin
        reg_access(1'b1, ctx_reg(c, 'h00), 32'(bits), 4'hF, data, err);
        if (err) fail("boundary: CTX_CTRL write answered with an error");
      end
      begin
        #1;
        while (!(dut.u_ctx.ctrl_wr && dut.u_ctx.reg_ctx == CTX_W'(c))) @(negedge clk);
        if (!sched.ready[c]) fail($sformatf("boundary: context %0d not READY at the run", c));
        ctl.run_valid = 1'b1;
        ctl.run_ctx   = CTX_W'(c);
        @(posedge clk);
        if (irq_set[IRQ_DEBUG]) seen_debug = 1'b1;
        #1;
        ctl.run_valid = 1'b0;
        repeat (3) begin
          @(posedge clk);
          if (irq_set[IRQ_DEBUG]) seen_debug = 1'b1;
        end
      end
    join
    @(negedge clk);
  endtask

  task automatic test_boundary();
    bit              seen;
    longint unsigned sent;
    bind_ctx(1, 3);
    bind_ctx(2, 4);
    ctx_cmd(1, 4'b0001);
    ctx_cmd(2, 4'b0001);
    tick(2);

    // a run and a leave show in the next cycle
    ctl_run(1);
    expect_state(1, CS_RUNNING, "boundary: run");
    if (sched.ready[1] || !dut.u_ctx.running[1]) fail("boundary: run not shown in the next cycle");
    ctl_leave(1, LV_YIELD);
    expect_state(1, CS_READY, "boundary: yield");
    if (!sched.ready[1]) fail("boundary: yield not shown in the next cycle");

    // HALT in the cycle of the run finds the context RUNNING
    run_with_cmd(1, 4'b0010, seen);
    expect_state(1, CS_RUNNING, "boundary: HALT in the cycle of the run");
    if (!sched.halt_req[1]) fail("boundary: HALT in the cycle of the run left no pending halt");
    if (seen) fail("boundary: DEBUG for a halt that is only pending");
    ctl_leave(1, LV_YIELD);
    expect_state(1, CS_HALTED, "boundary: pending halt taken at the leave");
    ctx_cmd(1, 4'b0100);
    expect_state(1, CS_READY, "boundary: resume");

    // HALT and RESUME in one write, in the cycle of the run
    run_with_cmd(1, 4'b0110, seen);
    expect_state(1, CS_RUNNING, "boundary: HALT then RESUME in the cycle of the run");
    if (sched.halt_req[1]) fail("boundary: HALT then RESUME left a pending halt");
    if (seen) fail("boundary: DEBUG for a withdrawn halt");
    ctl_leave(1, LV_YIELD);
    expect_state(1, CS_READY, "boundary: plain yield");

    // HALT of a READY context with no run still raises DEBUG
    seen = 1'b0;
    fork
      ctx_cmd(2, 4'b0010);
      repeat (8) begin
        @(posedge clk);
        if (irq_set[IRQ_DEBUG]) seen = 1'b1;
      end
    join
    expect_state(2, CS_HALTED, "boundary: HALT of a READY context");
    if (!seen) fail("boundary: no DEBUG for the halt of a READY context");

    // a fault leave raises FAULT and the controller's request starts the
    // sequence one cycle later than a DMA request
    ack_delay_max = 0;
    ctl_run(1);
    seen = 1'b0;
    fork
      ctl_leave(1, LV_FAULT);
      repeat (3) begin
        @(posedge clk);
        if (irq_set[IRQ_FAULT]) seen = 1'b1;
      end
    join
    if (!seen) fail("boundary: no FAULT for a fault leave");
    @(negedge clk);
    request_abort(abort_ctl, 3, AC_FAULT, 0);
    sent = cycle;
    tick(30);
    if (first_cycle[3] - sent != 3)
      fail($sformatf("boundary: controller request to first kill cycle %0d, expected 3",
                     first_cycle[3] - sent));
    request_abort(abort_dma, 4, AC_DMA, 0);
    sent = cycle;
    tick(30);
    if (first_cycle[4] - sent != 2)
      fail($sformatf("boundary: DMA request to first kill cycle %0d, expected 2",
                     first_cycle[4] - sent));
  endtask

  // ===========================================================================
  // Test: run control around a leave, at fixed offsets
  // ===========================================================================

  localparam int unsigned CORNER_LEAVER = 3;
  localparam int unsigned CORNER_NEXT = 6;

  // Bring a started context to READY with no halt pending and no step
  task automatic corner_settle(int c);
    if (r_state[c] == CS_RUNNING) begin
      @(negedge clk);
      idle_inputs();
      model_compare("corner: settle");
      ctl.leave_valid = 1'b1;
      ctl.leave_ctx   = CTX_W'(c);
      ctl.leave_kind  = LV_YIELD;
    end
    @(negedge clk);
    idle_inputs();
    model_compare("corner: settle");
    reg_req.valid  = 1'b1;
    reg_req.write  = 1'b1;
    reg_req.strobe = 4'hF;
    reg_req.addr   = ctx_reg(c, 'h00);
    reg_req.wdata  = 32'h6;
  endtask

  // One leave of the leaving context in cycle 0 and one CTX_CTRL write in
  // cycle offset. The setup runs the leaving context with a halt pending
  // (prior 1) or with its step bit set (prior 2). With switch set, the leave
  // comes with a run of the next context, and with to_next set the write
  // goes to that context instead.
  task automatic corner_case(leave_e kind, bit bp, logic [3:0] bits, int offset, int prior,
                             bit switch_ctx, bit to_next, ref int met);
    int target;
    target = to_next ? CORNER_NEXT : CORNER_LEAVER;
    corner_settle(CORNER_LEAVER);
    corner_settle(CORNER_NEXT);
    if (prior == 2) begin
      @(negedge clk);
      idle_inputs();
      model_compare("corner: setup");
      reg_req.valid  = 1'b1;
      reg_req.write  = 1'b1;
      reg_req.strobe = 4'hF;
      reg_req.addr   = ctx_reg(CORNER_LEAVER, 'h00);
      reg_req.wdata  = 32'hA;
    end
    repeat (2) begin
      @(negedge clk);
      idle_inputs();
      model_compare("corner: setup");
    end
    if (r_state[CORNER_LEAVER] != CS_READY || r_state[CORNER_NEXT] != CS_READY)
      fail("corner: contexts not READY at the start of a case");
    ctl.run_valid = 1'b1;
    ctl.run_ctx   = CTX_W'(CORNER_LEAVER);
    if (prior == 1) begin
      @(negedge clk);
      idle_inputs();
      model_compare("corner: setup");
      reg_req.valid  = 1'b1;
      reg_req.write  = 1'b1;
      reg_req.strobe = 4'hF;
      reg_req.addr   = ctx_reg(CORNER_LEAVER, 'h00);
      reg_req.wdata  = 32'h2;
    end

    for (int k = -3; k <= 3; k++) begin
      @(negedge clk);
      idle_inputs();
      model_compare($sformatf("corner %s bp %0d write 0x%h at %0d prior %0d switch %0d to %0d, cycle %0d",
                              kind.name(), bp, bits, offset, prior, switch_ctx, target, k));
      if (k == 0) begin
        if (r_state[CORNER_LEAVER] != CS_RUNNING) fail("corner: leaving context not RUNNING");
        ctl.leave_valid = 1'b1;
        ctl.leave_ctx   = CTX_W'(CORNER_LEAVER);
        ctl.leave_kind  = kind;
        ctl.leave_mask  = 16'h0100;
        ctl.leave_units = 6'b000001;
        ctl.bp_hit      = bp;
        ctl.bp_ctx      = CTX_W'(CORNER_LEAVER);
        if (switch_ctx && r_state[CORNER_NEXT] == CS_READY) begin
          ctl.run_valid = 1'b1;
          ctl.run_ctx   = CTX_W'(CORNER_NEXT);
        end
      end
      if (k == offset) begin
        reg_req.valid  = 1'b1;
        reg_req.write  = 1'b1;
        reg_req.strobe = 4'hF;
        reg_req.addr   = ctx_reg(target, 'h00);
        reg_req.wdata  = 32'(bits);
        if (k == 0) met++;
      end
    end
    @(negedge clk);
    idle_inputs();
    model_compare("corner: end");
    corner_settle(CORNER_NEXT);
    @(negedge clk);
    idle_inputs();
    model_compare("corner: end");
  endtask

  // A CTX_CTRL write in cycle offset of an abort of the running context's
  // group. Up to the restart step the context is parked and the write has no
  // effect. Later it acts on the restarted context, WAITING with mask 0.
  task automatic corner_abort(logic [3:0] bits, int offset);
    int         restart_at = -1;
    bit         late;
    ctx_state_e want;
    bit         want_step;
    do_reset();
    bind_ctx(CORNER_LEAVER, 12);
    ctx_cmd(CORNER_LEAVER, 4'b0001);
    tick(2);
    ctl_run(CORNER_LEAVER);
    for (int t = 0; t < offset + 30; t++) begin
      @(negedge clk);
      idle_inputs();
      if (dut.abort_restart.valid && dut.abort_restart.groups[12]) restart_at = t;
      if (t == 0) request_abort(abort_dma, 12, AC_DMA, 0);
      if (t == offset) begin
        reg_req.valid  = 1'b1;
        reg_req.write  = 1'b1;
        reg_req.strobe = 4'hF;
        reg_req.addr   = ctx_reg(CORNER_LEAVER, 'h00);
        reg_req.wdata  = 32'(bits);
        late           = restart_at >= 0 && restart_at < t;
      end
    end
    if (restart_at < 0) fail("corner: no restart step after the abort");
    want      = CS_WAITING;
    want_step = 1'b0;
    if (late && bits[1]) begin
      want      = (bits[2] || bits[3]) ? CS_READY : CS_HALTED;
      want_step = bits[3] && !bits[2];
    end
    if (state_of(CORNER_LEAVER) !== want || sched.step[CORNER_LEAVER] !== want_step ||
        sched.halt_req[CORNER_LEAVER] !== 1'b0) begin
      fail($sformatf(
           "corner: write 0x%h in cycle %0d of an abort (restart step %0d): %s step %0d halt %0d, expected %s step %0d",
           bits, offset, restart_at, state_of(CORNER_LEAVER).name(), sched.step[CORNER_LEAVER],
           sched.halt_req[CORNER_LEAVER], want.name(), want_step));
    end
  endtask

  task automatic test_corner();
    leave_e      kinds    [7] = '{LV_YIELD, LV_WAIT, LV_VWAIT, LV_RETRY, LV_HALT, LV_HALT, LV_FAULT};
    bit          kind_bp  [7] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0};
    logic  [3:0] commands [8] = '{4'hA, 4'h6, 4'h2, 4'h8, 4'h4, 4'h1, 4'hB, 4'hE};
    int          cases = 0;
    int          met = 0;
    bind_ctx(CORNER_LEAVER, 12);
    bind_ctx(CORNER_NEXT, 13);
    ctx_cmd(CORNER_LEAVER, 4'b0001);
    ctx_cmd(CORNER_NEXT, 4'b0001);
    tick(2);
    model_clear();
    r_state[CORNER_LEAVER] = CS_READY;
    r_state[CORNER_NEXT]   = CS_READY;
    for (int c = 0; c < NUM_CTX; c++) r_pending[c] = dut.u_ctx.pending_r[c];
    model_on = 1'b1;

    // the leaving context alone, then a switch with the write to either side
    for (int shape = 0; shape < 3; shape++) begin
      for (int i = 0; i < 7; i++) begin
        for (int j = 0; j < 8; j++) begin
          for (int offset = -2; offset <= 2; offset++) begin
            for (int prior = 0; prior < 3; prior++) begin
              corner_case(kinds[i], kind_bp[i], commands[j], offset, prior, shape != 0,
                          shape == 2, met);
              cases++;
              if (errors > 20) return;
            end
          end
        end
      end
    end

    @(negedge clk);
    idle_inputs();
    model_on = 1'b0;
    $display("corner: %0d cases, %0d with the write in the cycle of the leave", cases, met);

    // writes around an abort, with every acknowledge at once
    ack_delay_max = 0;
    for (int j = 0; j < 8; j++) begin
      for (int offset = 0; offset < 10; offset++) begin
        corner_abort(commands[j], offset);
        if (errors > 20) return;
      end
    end
    $display("corner: 80 writes around an abort");
  endtask

  // ===========================================================================
  // Test: register errors
  // ===========================================================================

  task automatic test_regs();
    logic [31:0] data;
    logic        err;
    // read-only, unlisted, partial strobe and foreign offsets
    logic        case_write [7] = '{1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0};
    int          case_off   [7] = '{'h104, 'h130, 'h108, 'h408, 'h840, 'h808, 'h000};
    logic [ 3:0] case_strobe[7] = '{4'hF, 4'hF, 4'h3, 4'hF, 4'hF, 4'hF, 4'hF};
    for (int i = 0; i < 7; i++) begin
      reg_access(case_write[i], REG_BASE + ADDR_W'(case_off[i]), 32'hFFFF_FFFF, case_strobe[i],
                 data, err);
      if (!err) fail($sformatf("offset 0x%03h accepted without error", case_off[i]));
      if (data !== '0) fail($sformatf("offset 0x%03h error read not zero", case_off[i]));
    end
    reg_access(1'b0, grp_reg(3, 'h01), '0, 4'hF, data, err);
    if (!err) fail("misaligned group offset accepted");
    reg_write(ctx_reg(5, 'h08), 32'hCAFE_0000);
    reg_access(1'b1, ctx_reg(5, 'h08), 32'h1234_5678, 4'h1, data, err);
    expect_reg(ctx_reg(5, 'h08), 32'hFFFF_FFFF, 32'hCAFE_0000, "partial write had no effect");
    reg_write(grp_reg(31, 'h04), 32'h0000_0075);
    expect_reg(grp_reg(31, 'h04), 32'hFFFF_FFFF, 32'h0000_0075, "class and priority");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int rounds;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
    fault = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      fault[c].cause = FC_ILLEGAL;
      fault[c].pc    = 32'h100 + 32'(c);
      fault[c].value = 32'hF00 + 32'(c);
    end
    kill_count = 0;
    do_reset();
    tick();

    case (test_name)
      "pick": test_pick(rounds);
      "wait": begin
        test_wait();
        test_timer();
      end
      "abort": begin
        test_abort(rounds / 10);
        do_reset();
        test_doomed();
      end
      "miss": test_miss();
      "slack": test_slack();
      "all": test_all();
      "debug": test_debug();
      "resume": test_resume();
      "boundary": test_boundary();
      "corner": test_corner();
      "reset": test_reset();
      "regs": test_regs();
      "traffic": test_traffic(rounds * 50);
      "chaos": test_chaos(rounds * 50);
      default: begin
        test_pick(rounds / 4);
        do_reset();
        test_wait();
        test_timer();
        do_reset();
        test_abort(rounds / 20);
        do_reset();
        test_miss();
        do_reset();
        test_all();
        do_reset();
        test_debug();
        do_reset();
        test_regs();
        test_reset();
      end
    endcase

    if (errors != 0) $error("tb_sched %s: %0d errors", test_name, errors);
    else $display("tb_sched %s: PASS in %0d cycles", test_name, cycle);
    $finish;
  end

endmodule
