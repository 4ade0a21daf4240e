// =============================================================================
// tb_ctl.sv : ak_ctl unit testbench with scheduler, bank and unit stand-ins
// =============================================================================

module tb_ctl;
  import ak_pkg::*;

  localparam realtime HALF_PERIOD = 1.389ns;
  localparam int QUIET_END = 200;

  // ===========================================================================
  // Clock, reset and options
  // ===========================================================================

  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  string                             image_file;
  string                             trace_file;
  int                                trace_fd;
  longint                            max_cycles;
  int                                ctx_mask;
  int                                unit_latency;
  int                                queue_depth;
  int                                handover_delay;
  int                                run_first_opt;
  longint                            reset_at;
  int unsigned                       reset_cycles;
  int                                bank_group;
  int                                bank_mask;
  int                                halt_ctx;
  longint                            halt_at;
  int                                step_ctx;
  int                                dbg_traffic;
  int                                dbg_checked;
  longint                            abort_at;
  int                                abort_at_group;
  int                                resume_after;
  int                                bp_ctx;
  logic   [       31:0]              bp_pc;
  logic   [NUM_CTX-1:0][   XLEN-1:0] start_pc;
  logic   [NUM_CTX-1:0][   XLEN-1:0] tohost;
  logic   [NUM_CTX-1:0][GROUP_W-1:0] ctx_group;
  logic   [NUM_CTX-1:0]              done_ctx;

  initial begin
    if (!$value$plusargs("image=%s", image_file)) image_file = "";
    if (!$value$plusargs("trace=%s", trace_file)) trace_file = "trace.txt";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("ctxs=%h", ctx_mask)) ctx_mask = 1;
    if (!$value$plusargs("unit_lat=%d", unit_latency)) unit_latency = 8;
    if (!$value$plusargs("queue_depth=%d", queue_depth)) queue_depth = QUEUE_DEPTH;
    if (!$value$plusargs("handover=%d", handover_delay)) handover_delay = 0;
    if (!$value$plusargs("run_first=%d", run_first_opt)) run_first_opt = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    if (!$value$plusargs("bank_group=%d", bank_group)) bank_group = 1;
    if (!$value$plusargs("bank_mask=%h", bank_mask)) bank_mask = 0;
    if (!$value$plusargs("halt_ctx=%d", halt_ctx)) halt_ctx = -1;
    if (!$value$plusargs("halt_at=%d", halt_at)) halt_at = -1;
    if (!$value$plusargs("step_ctx=%d", step_ctx)) step_ctx = -1;
    if (!$value$plusargs("resume=%d", resume_after)) resume_after = 0;
    if (!$value$plusargs("dbg_traffic=%d", dbg_traffic)) dbg_traffic = 0;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = -1;
    if (!$value$plusargs("abort_group=%d", abort_at_group)) abort_at_group = 1;
    if (!$value$plusargs("bp_ctx=%d", bp_ctx)) bp_ctx = -1;
    if (!$value$plusargs("bp_pc=%h", bp_pc)) bp_pc = 32'hFFFF_FFFF;
    for (int c = 0; c < NUM_CTX; c++) begin
      string key;
      logic [31:0] value;
      key = $sformatf("pc%0d=%%h", c);
      start_pc[c] = $value$plusargs(key, value) ? value : 32'h2000;
      key = $sformatf("tohost%0d=%%h", c);
      tohost[c] = $value$plusargs(key, value) ? value : 32'hFFFF_FFFF;
      key = $sformatf("group%0d=%%d", c);
      ctx_group[c] = $value$plusargs(key, value) ? GROUP_W'(value) : GROUP_W'(1);
    end
    trace_fd = $fopen(trace_file, "w");
    if (trace_fd == 0) $fatal(1, "cannot open %s", trace_file);
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  ctl2sched_t                 to_sched;
  sched2ctl_t                 from_sched;
  abort_req_t                 abort_req;
  fault_rec_t  [ NUM_CTX-1:0] fault_rec;
  kill_t                      kill;
  logic                       kill_ack;
  logic                       cpl_valid;
  cpl_t                       cpl;
  logic        [NUM_UNIT-1:0] job_valid;
  job_t                       job;
  logic        [NUM_UNIT-1:0] job_ready;
  logic        [NUM_UNIT-1:0] unit_idle;
  own_op_t                    own_op;
  bank_stat_t  [NUM_BANK-1:0] bank_stat;
  scalar_req_t                scalar_req;
  scalar_rsp_t                scalar_rsp;
  bus_req_t                   reg_req;
  bus_rsp_t                   reg_rsp;
  bus_req_t                   dbg_req;
  bus_rsp_t                   dbg_rsp;
  bp_cfg_t                    bp_cfg;
  retire_t                    retire;

  ak_ctl #(
      .UNITS_BUILT(6'b000001)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_to_sched  (to_sched),
      .i_from_sched(from_sched),
      .o_abort_req (abort_req),
      .o_fault_rec (fault_rec),
      .i_kill      (kill),
      .o_kill_ack  (kill_ack),
      .i_cpl_valid (cpl_valid),
      .i_cpl       (cpl),
      .o_job_valid (job_valid),
      .o_job       (job),
      .i_job_ready (job_ready),
      .i_unit_idle (unit_idle),
      .o_own_op    (own_op),
      .i_bank_stat (bank_stat),
      .o_scalar_req(scalar_req),
      .i_scalar_rsp(scalar_rsp),
      .o_reg_req   (reg_req),
      .i_reg_rsp   (reg_rsp),
      .i_dbg_req   (dbg_req),
      .o_dbg_rsp   (dbg_rsp),
      .i_bp_cfg    (bp_cfg),
      .o_retire    (retire)
  );

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : cycle;

  // ===========================================================================
  // Scheduler stand-in
  // ===========================================================================

  ctx_state_e [NUM_CTX-1:0]                     state;
  logic       [NUM_CTX-1:0][NUM_EVENT-1:0]      pending;
  logic       [NUM_CTX-1:0][NUM_EVENT-1:0]      wait_mask;
  logic       [NUM_CTX-1:0][ NUM_UNIT-1:0]      wait_units;
  logic       [NUM_CTX-1:0][ NUM_UNIT-1:0][7:0] busy_count;
  logic       [NUM_CTX-1:0][  EPOCH_W-1:0]      epoch;
  logic       [NUM_CTX-1:0]                     park;
  logic       [NUM_CTX-1:0]                     restart;
  logic       [NUM_CTX-1:0]                     restart_ready;
  logic       [  CTX_W-1:0]                     last_run;
  logic                                         pick1_valid;
  logic       [  CTX_W-1:0]                     pick1;
  logic                                         pick2_valid;
  logic       [  CTX_W-1:0]                     pick2;
  int                                           abort_timer;
  logic       [GROUP_W-1:0]                     abort_queue   [      $];
  logic       [GROUP_W-1:0]                     abort_group;
  int                                           retry_leaves;
  int                                           faults_seen;
  int                                           halts_seen;
  int                                           bp_seen;
  int                                           halt_timer    [NUM_CTX];
  int                                           aborts_seen;

  always_comb begin
    from_sched             = '0;
    from_sched.run_first   = 1'(run_first_opt);
    from_sched.pick1_valid = pick1_valid;
    from_sched.pick1_ctx   = pick1;
    from_sched.pick2_valid = pick2_valid;
    from_sched.pick2_ctx   = pick2;
    from_sched.park        = park;
    from_sched.restart     = restart;
    from_sched.now         = 32'(cycle);
    for (int c = 0; c < NUM_CTX; c++) begin
      from_sched.ready[c] = state[c] == CS_READY;
      from_sched.restart_pc[c] = start_pc[c];
      from_sched.restart_sp[c] = '0;
      from_sched.group[c] = ctx_group[c];
      from_sched.epoch[c] = epoch[c];
      from_sched.armed[c] = 1'b1;
      from_sched.deadline[c] = 32'h1000_0000 + 32'(c);
      from_sched.pending[c] = pending[c];
      from_sched.halt_req[c]   = (c == halt_ctx) && halt_at >= 0 && cycle >= halt_at &&
                                 cycle < halt_at + 10;
      from_sched.step[c] = (c == step_ctx);
      for (int u = 0; u < NUM_UNIT; u++) from_sched.busy[c][u] = busy_count[c][u] != 0;
    end
    kill.valid = abort_timer > 0;
    kill.groups = NUM_GROUP'(1) << abort_group;
  end

  // Round robin after the last context that ran
  always @(posedge clk) begin
    int n;
    pick1_valid <= 1'b0;
    pick2_valid <= 1'b0;
    n = 0;
    for (int k = 1; k <= NUM_CTX; k++) begin
      int c;
      c = (int'(last_run) + k) % NUM_CTX;
      if (state[c] == CS_READY) begin
        if (n == 0) begin
          pick1_valid <= 1'b1;
          pick1       <= CTX_W'(c);
        end else if (n == 1) begin
          pick2_valid <= 1'b1;
          pick2       <= CTX_W'(c);
        end
        n++;
      end
    end
  end

  logic start_req;

  task automatic start_contexts();
    @(negedge clk);
    start_req = 1'b1;
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      park        <= '0;
      restart     <= '0;
      last_run    <= '0;
      abort_timer <= 0;
      abort_group <= '0;
    end else if (start_req) begin
      start_req <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        state[c]      <= CS_IDLE;
        pending[c]    <= '0;
        wait_mask[c]  <= '0;
        wait_units[c] <= '0;
        epoch[c]      <= '0;
        for (int u = 0; u < NUM_UNIT; u++) busy_count[c][u] <= '0;
      end
      restart       <= NUM_CTX'(ctx_mask);
      restart_ready <= NUM_CTX'(ctx_mask);
    end else begin
      restart <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (restart[c]) begin
          state[c] <= restart_ready[c] ? CS_READY : CS_WAITING;
          wait_mask[c] <= '0;
          pending[c] <= '0;
          for (int u = 0; u < NUM_UNIT; u++) busy_count[c][u] <= '0;
        end
      end

      // Events
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [NUM_EVENT-1:0] set_mask;
        logic [NUM_EVENT-1:0] clear_mask;
        set_mask   = '0;
        clear_mask = '0;
        if (to_sched.post_valid && to_sched.post_ctx == CTX_W'(c)) set_mask[EV_SW] = 1'b1;
        if (cpl_valid && cpl.ctx == CTX_W'(c)) set_mask[EV_JOB] = 1'b1;
        if (cycle % 16 == 0 || cpl_valid) set_mask[EV_RETRY] = 1'b1;
        if (to_sched.ev_clear_valid && to_sched.ev_clear_ctx == CTX_W'(c)) begin
          clear_mask = to_sched.ev_clear_mask;
        end
        pending[c] <= (pending[c] & ~clear_mask) | set_mask;
      end

      // Outstanding jobs
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int u = 0; u < NUM_UNIT; u++) begin
          busy_count[c][u] <= busy_count[c][u]
            + 8'(to_sched.issue_valid && to_sched.issue_ctx == CTX_W'(c) &&
                 to_sched.issue_unit == unit_e'(u))
            - 8'(cpl_valid && cpl.ctx == CTX_W'(c) && cpl.unit == unit_e'(u));
        end
      end

      // Debugger resume of halted contexts
      for (int c = 0; c < NUM_CTX; c++) begin
        if (state[c] == CS_HALTED && resume_after > 0 && !done_ctx[c]) begin
          if (halt_timer[c] > 1) begin
            halt_timer[c] <= halt_timer[c] - 1;
          end else begin
            state[c] <= CS_READY;
          end
        end
      end

      // Wake
      for (int c = 0; c < NUM_CTX; c++) begin
        if (state[c] == CS_WAITING && !park[c] &&
            (((pending[c] & wait_mask[c]) != '0) ||
             (wait_units[c] != '0 && (from_sched.busy[c] & wait_units[c]) == '0))) begin
          state[c] <= CS_READY;
          wait_units[c] <= '0;
        end
      end

      // Leave and run
      if (to_sched.leave_valid && !park[to_sched.leave_ctx]) begin
        automatic int c = int'(to_sched.leave_ctx);
        $fdisplay(trace_fd, "LEAVE %0d %0d %0d", cycle, c, to_sched.leave_kind);
        if (to_sched.leave_kind == LV_RETRY) retry_leaves++;
        if (to_sched.bp_hit) bp_seen++;
        halt_timer[c] <= resume_after;
        if (from_sched.halt_req[c] || from_sched.step[c] || to_sched.leave_kind == LV_HALT) begin
          halts_seen++;
          state[c] <= CS_HALTED;
        end else begin
          unique case (to_sched.leave_kind)
            LV_YIELD: state[c] <= CS_READY;
            LV_HALT:  state[c] <= CS_HALTED;
            LV_VWAIT: begin
              state[c] <= CS_WAITING;
              wait_units[c] <= to_sched.leave_units;
              wait_mask[c] <= '0;
            end
            default: begin
              state[c] <= CS_WAITING;
              wait_mask[c] <= to_sched.leave_mask;
            end
          endcase
        end
      end
      if (to_sched.run_valid) begin
        $fdisplay(trace_fd, "RUN %0d %0d", cycle, to_sched.run_ctx);
        if (state[to_sched.run_ctx] != CS_READY) begin
          $error("context %0d started while not READY", to_sched.run_ctx);
        end
        state[to_sched.run_ctx] <= CS_RUNNING;
        last_run <= to_sched.run_ctx;
      end

      // Abort: park the group for a while, then restart it waiting for nothing
      if (abort_req.valid) begin
        $fdisplay(trace_fd, "ABORT %0d %0d %0d", cycle, abort_req.group, abort_req.cause);
        aborts_seen++;
        abort_queue.push_back(abort_req.group);
      end

      // An abort from outside the controller, such as a missed deadline
      if (cycle == abort_at) begin
        $fdisplay(trace_fd, "ABORT %0d %0d 1", cycle, abort_at_group);
        aborts_seen++;
        abort_queue.push_back(GROUP_W'(abort_at_group));
      end
      if (abort_timer == 0 && abort_queue.size() != 0) begin
        automatic logic [GROUP_W-1:0] group = abort_queue.pop_front();
        abort_timer <= 20;
        abort_group <= group;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (ctx_group[c] == group) park[c] <= 1'b1;
        end
      end else if (abort_timer > 1) begin
        abort_timer <= abort_timer - 1;
      end else if (abort_timer == 1 && kill_ack) begin
        abort_timer <= 0;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (park[c]) begin
            park[c] <= 1'b0;
            restart[c] <= 1'b1;
            restart_ready[c] <= 1'b0;
            epoch[c] <= epoch[c] + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Bank status and scalar path stand-in
  // ===========================================================================

  logic       [NUM_BANK-1:0][  XLEN-1:0] bank_data      [BANK_WORDS];
  int                                    handover_timer [  NUM_BANK];
  owner_t                                handover_to    [  NUM_BANK];
  logic                                  scalar_pending;

  bank_stat_t [NUM_BANK-1:0]             bank_reg;
  logic       [NUM_DESC-1:0]             cpl_desc_valid;
  logic       [NUM_DESC-1:0][BANK_W-1:0] cpl_banks;

  always_comb begin
    bank_stat = bank_reg;
    for (int b = 0; b < NUM_BANK; b++) begin
      bank_stat[b].ticket_full = 3'(bank_reg[b].ticket_next - bank_reg[b].ticket_serve) >=
                                 3'(MAX_TICKETS);
      bank_stat[b].quiet = bank_reg[b].ticket_next == bank_reg[b].ticket_serve;
    end
  end

  assign scalar_rsp.ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANK; b++) begin
        owner_t initial_owner;
        initial_owner = bank_mask[b] ?
        '{kind: OWN_GROUP, id: GROUP_W'(bank_group)}
        :
        '{kind: OWN_FREE, id: '0};
        bank_reg[b].owner        <= initial_owner;
        bank_reg[b].owner_final  <= initial_owner;
        bank_reg[b].home         <= '{kind: OWN_FREE, id: '0};
        bank_reg[b].ticket_next  <= '0;
        bank_reg[b].ticket_serve <= '0;
        handover_timer[b]        <= 0;
      end
      scalar_rsp.rvalid <= 1'b0;
    end else begin
      // Ownership operations take effect after the hand-over delay
      for (int b = 0; b < NUM_BANK; b++) begin
        if (handover_timer[b] > 1) begin
          handover_timer[b] <= handover_timer[b] - 1;
        end else if (handover_timer[b] == 1) begin
          handover_timer[b] <= 0;
          bank_reg[b].owner <= handover_to[b];
          bank_reg[b].ticket_serve <= bank_reg[b].ticket_serve + 1'b1;
        end
      end
      if (own_op.valid) begin
        owner_t next_owner;
        unique case (own_op.op)
          BOP_CLAIM: next_owner = '{kind: OWN_GROUP, id: own_op.group};
          BOP_GIVE:  next_owner = '{kind: OWN_GROUP, id: own_op.target};
          default:   next_owner = bank_reg[own_op.bank].home;
        endcase
        bank_reg[own_op.bank].owner_final <= next_owner;
        bank_reg[own_op.bank].ticket_next <= bank_reg[own_op.bank].ticket_next + 1'b1;
        handover_to[own_op.bank] <= next_owner;
        handover_timer[own_op.bank] <= handover_delay + 1;
        $fdisplay(trace_fd, "OWN %0d %0d %0d %0d", cycle, own_op.op, own_op.bank, own_op.group);
      end
      for (int u = 0; u < NUM_UNIT; u++) begin
        if (job_valid[u] && job_ready[u]) begin
          for (int i = 0; i < NUM_DESC; i++) begin
            if (job.desc_valid[i]) begin
              bank_reg[job.desc[i].bank].ticket_next <=
                bank_reg[job.desc[i].bank].ticket_next + 1'b1;
            end
          end
        end
      end
      if (cpl_valid) begin
        for (int i = 0; i < NUM_DESC; i++) begin
          if (cpl_desc_valid[i]) begin
            bank_reg[cpl_banks[i]].ticket_serve <= bank_reg[cpl_banks[i]].ticket_serve + 1'b1;
          end
        end
      end

      // Scalar access, answered the next cycle
      scalar_rsp.rvalid <= scalar_req.valid;
      if (scalar_req.valid) begin
        owner_t mine;
        mine = '{kind: OWN_GROUP, id: scalar_req.group};
        scalar_rsp.deny <= bank_reg[scalar_req.bank].owner != mine &&
                           bank_reg[scalar_req.bank].owner_final != mine;
        scalar_rsp.wait_handover <= bank_reg[scalar_req.bank].owner != mine &&
                                    bank_reg[scalar_req.bank].owner_final == mine;
        scalar_rsp.rdata <= bank_data[scalar_req.word][scalar_req.bank];
        if (scalar_req.write && bank_reg[scalar_req.bank].owner == mine) begin
          bank_data[scalar_req.word][scalar_req.bank] <= scalar_req.wdata;
        end
        $fdisplay(trace_fd, "SCALAR %0d %0d %0d %0d", cycle, scalar_req.write, scalar_req.bank,
                  scalar_req.word);
      end
    end
  end

  // ===========================================================================
  // Unit stand-in: a queue per unit, one job at a time, fixed latency
  // ===========================================================================

  job_t                            queue         [NUM_UNIT] [$];
  int                              busy_timer    [NUM_UNIT];
  job_t                            current       [NUM_UNIT];
  logic [NUM_UNIT-1:0]             current_valid;
  cpl_t                            cpl_queue     [       $];
  logic [NUM_DESC-1:0][BANK_W-1:0] banks_queue   [       $];
  logic [NUM_DESC-1:0]             valid_queue   [       $];
  int                              jobs_seen;
  int                              fast_seen;

  always_comb begin
    for (int u = 0; u < NUM_UNIT; u++) job_ready[u] = queue[u].size() < queue_depth;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < NUM_UNIT; u++) begin
        queue[u].delete();
        busy_timer[u] <= 0;
        current_valid[u] <= 1'b0;
        unit_idle[u] <= 1'b1;
      end
      cpl_valid <= 1'b0;
      cpl_queue.delete();
      banks_queue.delete();
      valid_queue.delete();
    end else begin
      for (int u = 0; u < NUM_UNIT; u++) begin
        if (job_valid[u] && job_ready[u]) begin
          queue[u].push_back(job);
          jobs_seen++;
          if (job.fast) fast_seen++;
          $fdisplay(trace_fd, "JOB %0d %0d %0d %0d %0d %0d %h %h %h", cycle, u, job.ctx, job.slot,
                    job.fast, job.op, job.param[0], job.param[1], job.ticket);
        end
        if (current_valid[u]) begin
          if (busy_timer[u] > 1) begin
            busy_timer[u] <= busy_timer[u] - 1;
          end else begin
            cpl_t record;
            logic [NUM_DESC-1:0][BANK_W-1:0] banks;
            current_valid[u] <= 1'b0;
            record.unit      = unit_e'(u);
            record.ctx       = current[u].ctx;
            record.group     = current[u].group;
            record.epoch     = current[u].epoch;
            record.slot      = current[u].slot;
            record.status    = CST_DONE;
            record.result[0] = current[u].param[0] + current[u].param[1];
            record.result[1] = {25'h0, current[u].op};
            for (int i = 0; i < NUM_DESC; i++) banks[i] = current[u].desc[i].bank;
            cpl_queue.push_back(record);
            banks_queue.push_back(banks);
            valid_queue.push_back(current[u].desc_valid);
          end
        end else if (queue[u].size() != 0) begin
          current[u] <= queue[u].pop_front();
          current_valid[u] <= 1'b1;
          busy_timer[u] <= unit_latency;
        end
        unit_idle[u] <= !current_valid[u] && queue[u].size() == 0 &&
                        !(job_valid[u] && job_ready[u]);
      end

      // One completion per cycle, none for a group being aborted
      cpl_valid <= 1'b0;
      if (cpl_queue.size() != 0) begin
        cpl_t record;
        record = cpl_queue.pop_front();
        cpl_banks <= banks_queue.pop_front();
        cpl_desc_valid <= valid_queue.pop_front();
        if (!(kill.valid && kill.groups[record.group]) && record.epoch == epoch[record.ctx]) begin
          cpl_valid <= 1'b1;
          cpl <= record;
        end
      end
    end
  end

  // ===========================================================================
  // Register window stand-in: offsets below 0x800 are plain storage
  // ===========================================================================

  logic [XLEN-1:0] reg_store[512];

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_rsp.rvalid <= 1'b0;
    end else begin
      reg_rsp.rvalid <= reg_req.valid;
      reg_rsp.err    <= reg_req.addr[11];
      reg_rsp.rdata  <= reg_req.write ? '0 : reg_store[reg_req.addr[10:2]];
      if (reg_req.valid && reg_req.write && !reg_req.addr[11]) begin
        reg_store[reg_req.addr[10:2]] <= reg_req.wdata;
      end
    end
  end

  assign reg_rsp.ready = 1'b1;

  // ===========================================================================
  // Debug port loader
  // ===========================================================================

  task automatic dbg_access(input logic write, input logic [19:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] rdata, output logic err);
    int guard;
    dbg_req.valid  <= 1'b1;
    dbg_req.write  <= write;
    dbg_req.addr   <= addr;
    dbg_req.wdata  <= data;
    dbg_req.strobe <= strobe;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      if (guard > 1000) $fatal(1, "debug port never ready");
    end while (!dbg_rsp.ready);
    dbg_req.valid <= 1'b0;
    guard = 0;
    while (!dbg_rsp.rvalid) begin
      @(posedge clk);
      guard++;
      if (guard > 1000) $fatal(1, "debug port never answered");
    end
    rdata = dbg_rsp.rdata;
    err   = dbg_rsp.err;
  endtask

  logic [19:0] image_addr[$];
  logic [31:0] image_data[$];

  task automatic read_image();
    int fd;
    logic [31:0] addr;
    logic [31:0] data;
    image_addr.delete();
    image_data.delete();
    if (image_file == "") return;
    fd = $fopen(image_file, "r");
    if (fd == 0) $fatal(1, "cannot open image %s", image_file);
    while ($fscanf(
        fd, "%h %h\n", addr, data
    ) == 2) begin
      image_addr.push_back(addr[19:0]);
      image_data.push_back(data);
    end
    $fclose(fd);
  endtask

  task automatic load_image();
    logic [31:0] rdata;
    logic        err;
    foreach (image_addr[i]) begin
      dbg_access(1'b1, image_addr[i], image_data[i], 4'hF, rdata, err);
      if (err) $error("debug write to %h refused", image_addr[i]);
    end
  endtask

  // ===========================================================================
  // Retire trace and yield latency
  // ===========================================================================

  longint               switch_cycle;
  logic                 switch_open;
  int                   yield_latency_max;
  int                   yield_samples;
  int                   half_samples;
  int                   word_samples;

  // No job or ownership operation of a group while it is killed, and nothing
  // retires for a context that an abort has restarted
  logic   [NUM_CTX-1:0] aborted_ctx;

  always @(posedge clk) begin
    if (!rst_n || start_req) begin
      aborted_ctx <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (restart[c] && !restart_ready[c]) aborted_ctx[c] <= 1'b1;
      end
      if (kill.valid && job_valid != '0 && kill.groups[job.group]) begin
        $error("job of group %0d issued while it is killed", job.group);
      end
      if (kill.valid && own_op.valid && kill.groups[own_op.group]) begin
        $error("ownership operation of group %0d issued while it is killed", own_op.group);
      end
      if (retire.valid && aborted_ctx[retire.ctx]) begin
        $error("context %0d retired an instruction after its abort restart", retire.ctx);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && retire.valid) begin
      $fdisplay(trace_fd, "R %0d %0d %h %h %0d %0d %h %0d %h %h %h", cycle, retire.ctx, retire.pc,
                retire.insn, retire.rd_we, retire.rd, retire.rd_value, retire.mem_we,
                retire.mem_addr, retire.mem_strobe, retire.mem_wdata);
      if (retire.mem_we && {12'h0, retire.mem_addr} == tohost[retire.ctx]) begin
        done_ctx[retire.ctx] <= 1'b1;
      end
    end
  end

  // A yield leaves from ID; the next context issues when its first
  // instruction is in EX.
  always @(posedge clk) begin
    if (!rst_n) begin
      switch_open <= 1'b0;
    end else begin
      if (to_sched.leave_valid && to_sched.leave_kind == LV_YIELD && to_sched.run_valid) begin
        switch_open  <= 1'b1;
        switch_cycle <= cycle;
      end else if (to_sched.leave_valid || to_sched.run_valid) begin
        // The new context left before issuing: no sample
        switch_open <= 1'b0;
      end else if (switch_open && u_dut.ex_r.valid && !u_dut.ex_r.pseudo &&
                   u_dut.ex_r.ctx == u_dut.run_ctx_r) begin
        automatic int latency = int'(cycle - switch_cycle);
        switch_open <= 1'b0;
        yield_samples++;
        if (u_dut.ex_r.pc[1]) half_samples++;
        else word_samples++;
        if (latency > yield_latency_max) yield_latency_max = latency;
        $fdisplay(trace_fd, "YIELDLAT %0d %0d %h", cycle, latency, u_dut.ex_r.pc);
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int quiet_cycles;

  // Debug reads of ITCM and read-modify-writes of spare DTCM while the
  // program runs, each checked
  task automatic debug_traffic();
    logic [31:0] rdata;
    logic [31:0] expect_word[4];
    logic        err;
    for (int w = 0; w < 4; w++) expect_word[w] = '0;
    for (int w = 0; w < 4; w++) begin
      dbg_access(1'b1, 20'h11F00 + 20'(4 * w), 32'h0, 4'hF, rdata, err);
    end
    for (int n = 0; n < dbg_traffic; n++) begin
      int k;
      int w;
      logic [31:0] data;
      logic [3:0] strobe;
      repeat ($urandom_range(3, 17)) @(posedge clk);
      do k = $urandom_range(0, image_addr.size() - 1); while (image_addr[k] >= 20'h04000);
      dbg_access(1'b0, image_addr[k], '0, 4'hF, rdata, err);
      if (err !== 1'b0 || rdata !== image_data[k]) begin
        $error("debug read of %h gave %h, expected %h", image_addr[k], rdata, image_data[k]);
      end
      w = $urandom_range(0, 3);
      data = $urandom;
      strobe = 4'($urandom_range(1, 15));
      dbg_access(1'b1, 20'h11F00 + 20'(4 * w), data, strobe, rdata, err);
      for (int b = 0; b < 4; b++) if (strobe[b]) expect_word[w][8*b+:8] = data[8*b+:8];
      dbg_access(1'b0, 20'h11F00 + 20'(4 * w), '0, 4'hF, rdata, err);
      if (err !== 1'b0 || rdata !== expect_word[w]) begin
        $error("debug DTCM word %0d is %h, expected %h", w, rdata, expect_word[w]);
      end
      dbg_access(1'b0, 20'h30000, '0, 4'hF, rdata, err);
      if (err !== 1'b1) $error("debug access to an unmapped address was not refused");
      dbg_checked++;
    end
  endtask

  initial begin
    logic [31:0] rdata;
    logic        err;

    rst_n = 1'b0;
    start_req = 1'b0;
    dbg_req = '0;
    bp_cfg = '0;
    if (bp_pc != 32'hFFFF_FFFF) begin
      bp_cfg.enable[0]    = 1'b1;
      bp_cfg.pc[0]        = bp_pc;
      bp_cfg.ctx_match[0] = bp_ctx >= 0;
      bp_cfg.ctx[0]       = CTX_W'(bp_ctx);
    end
    halts_seen = 0;
    bp_seen = 0;
    done_ctx = '0;
    cycle = 0;
    retry_leaves = 0;
    jobs_seen = 0;
    fast_seen = 0;
    faults_seen = 0;
    aborts_seen = 0;
    yield_latency_max = 0;
    yield_samples = 0;
    half_samples = 0;
    word_samples = 0;
    for (int c = 0; c < NUM_CTX; c++) state[c] = CS_IDLE;
    for (int w = 0; w < BANK_WORDS; w++) bank_data[w] = '0;
    read_image();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // An access in the first cycle after reset
    load_image();

    @(posedge clk);
    start_contexts();

    dbg_checked = 0;
    fork
      if (dbg_traffic > 0) debug_traffic();
      begin : run_loop
        quiet_cycles = 0;
        while (quiet_cycles < QUIET_END) begin
          @(posedge clk);
          if (cycle >= max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
          if (reset_at >= 0 && cycle == reset_at) begin
            $fdisplay(trace_fd, "RESET %0d", cycle);
            rst_n <= 1'b0;
            repeat (reset_cycles) @(posedge clk);
            rst_n <= 1'b1;
            reset_at = -1;
            done_ctx = '0;
            load_image();
            @(posedge clk);
            start_contexts();
          end
          if ((from_sched.ready == '0) && !u_dut.run_valid_r && cpl_queue.size() == 0 &&
              current_valid == '0 && abort_timer == 0 && abort_queue.size() == 0 &&
              !state_has_retry()) begin
            quiet_cycles++;
          end else begin
            quiet_cycles = 0;
          end
        end
      end
    join

    for (int c = 0; c < NUM_CTX; c++) begin
      $fdisplay(trace_fd, "FAULTREC %0d %0d %h %h", c, fault_rec[c].cause, fault_rec[c].pc,
                fault_rec[c].value);
      $fdisplay(trace_fd, "STATE %0d %0d", c, state[c]);
    end
    $fdisplay(trace_fd,
              "SUMMARY cycles=%0d jobs=%0d fast=%0d retries=%0d aborts=%0d halts=%0d bp=%0d",
              cycle, jobs_seen, fast_seen, retry_leaves, aborts_seen, halts_seen, bp_seen);
    $fdisplay(trace_fd, "DEBUG checked=%0d", dbg_checked);
    $fdisplay(trace_fd, "YIELD max=%0d samples=%0d word=%0d half=%0d", yield_latency_max,
              yield_samples, word_samples, half_samples);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (tohost[c] != 32'hFFFF_FFFF && !done_ctx[c]) begin
        $error("context %0d never reached its end marker", c);
      end
    end
    $fclose(trace_fd);
    $finish;
  end

  function automatic logic state_has_retry();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (state[c] == CS_WAITING && wait_mask[c][EV_RETRY]) return 1'b1;
      if (state[c] == CS_WAITING && wait_units[c] != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

endmodule
