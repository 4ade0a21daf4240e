// =============================================================================
// ak_sched.sv : task scheduler with contexts, groups and abort
// =============================================================================

module ak_sched
  import ak_pkg::*;
  import ak_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Controller
    input  ctl2sched_t               i_ctl,
    output sched2ctl_t               o_sched,
    input  abort_req_t               i_abort_ctl,
    input  fault_rec_t [NUM_CTX-1:0] i_fault,

    // DMA abort requests
    input abort_req_t i_abort_dma,

    // Event posts
    input ev_post_t [2*NUM_CHAN-1:0] i_dfe_ev,
    input ev_post_t [  NUM_BANK-1:0] i_mem_ev,

    // Completions from the units
    input  logic [NUM_UNIT-1:0] i_cpl_valid,
    input  cpl_t [NUM_UNIT-1:0] i_cpl,
    output logic [NUM_UNIT-1:0] o_cpl_ready,

    // Completions to the result slots
    output logic o_cpl_valid,
    output cpl_t o_cpl,

    // Kill to the units and ak_mem
    output kill_t                    o_kill,
    input  logic  [NUM_KILL_ACK-1:0] i_kill_ack,

    // Capture re-arm to ak_dfe
    output logic                 o_rearm_valid,
    output logic [NUM_GROUP-1:0] o_rearm_groups,

    // Registers and status to ak_cfg
    input  bus_req_t               i_reg_req,
    output bus_rsp_t               o_reg_rsp,
    input  logic     [NUM_CTX-1:0] i_post_mask,
    output logic     [NUM_IRQ-1:0] o_irq_set,
    output logic     [ TIME_W-1:0] o_time,
    output logic                   o_quiet,

    // Testbench trace of each abort sequence
    output abort_trace_t o_abort_trace
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Time and retry tick
  logic         [              TIME_W-1:0]                now_r;
  logic         [$clog2(RETRY_PERIOD)-1:0]                tick_r;

  // Contexts
  logic         [             NUM_CTX-1:0][NUM_EVENT-1:0] pending_r;
  logic         [             NUM_CTX-1:0]                halt_pend_r;
  logic         [             NUM_CTX-1:0]                step_r;
  logic         [             NUM_CTX-1:0]                restart_r;
  logic         [             NUM_CTX-1:0][  GROUP_W-1:0] group_r;
  logic         [             NUM_CTX-1:0][     XLEN-1:0] pc_r;
  logic         [             NUM_CTX-1:0][     XLEN-1:0] sp_r;
  logic         [             NUM_CTX-1:0]                parked;
  logic         [             NUM_CTX-1:0]                ready;
  logic         [             NUM_CTX-1:0]                running;
  logic         [             NUM_CTX-1:0][ NUM_UNIT-1:0] busy;

  // Event sources
  logic         [             NUM_CTX-1:0][NUM_EVENT-1:0] ev_set;
  logic                                                   retry_post;

  // Group table
  logic         [           NUM_GROUP-1:0]                grp_armed;
  logic         [           NUM_GROUP-1:0][   TIME_W-1:0] grp_abs;
  logic         [           NUM_GROUP-1:0][  EPOCH_W-1:0] grp_epoch;
  logic         [           NUM_GROUP-1:0][          2:0] grp_class;
  logic         [           NUM_GROUP-1:0][          2:0] grp_prio;
  group_op_t    [          2*NUM_CHAN-1:0]                detect;
  group_op_t                                              done_op;
  logic         [           NUM_GROUP-1:0]                miss_set;
  abort_req_t                                             reg_abort_req;

  // Abort sequencer
  abort_req_t   [       NUM_ABORT_SRC-1:0]                abort_req;
  abort_req_t                                             abort_ctl_r;
  group_set_t                                             abort_first;
  group_set_t                                             abort_park;
  group_set_t                                             abort_restart;
  group_set_t                                             abort_rearm;
  abort_cause_e [           NUM_GROUP-1:0]                abort_cause;
  logic         [           NUM_GROUP-1:0]                aborting;
  logic         [           NUM_GROUP-1:0]                accepted;
  logic         [             NUM_CTX-1:0]                doomed;
  logic         [             NUM_CTX-1:0]                doomed_r;
  logic                                                   pick1_valid;
  logic         [               CTX_W-1:0]                pick1_ctx;
  logic                                                   pick2_valid;
  logic         [               CTX_W-1:0]                pick2_ctx;
  logic                                                   run_first;
  logic         [             NUM_CTX-1:0][  GROUP_W-1:0] group_next;
  kill_t                                                  kill_seq;
  logic                                                   cpl_valid_seq;
  logic                                                   abort_busy;

  // Completions
  logic                                                   take_valid;
  cpl_t                                                   take;
  abort_req_t                                             bounds_req;

  // Timers
  logic         [           NUM_TIMER-1:0]                timer_fire;
  logic         [           NUM_TIMER-1:0][  GROUP_W-1:0] timer_group;

  // Registers
  reg_acc_t                                               acc;
  reg_ans_t                                               ans_group;
  reg_ans_t                                               ans_timer;
  reg_ans_t                                               ans_ctx;
  logic                                                   rsp_valid_r;
  logic                                                   rsp_err_r;
  logic         [                XLEN-1:0]                rsp_data_r;

  // Interrupt pulses
  logic                                                   irq_fault;
  logic                                                   irq_debug;

  // ===========================================================================
  // Time
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r  <= '0;
      tick_r <= '0;
    end else begin
      now_r  <= now_r + 1'b1;
      tick_r <= tick_r + 1'b1;
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  // Partial-strobe writes are refused without effect
  always_comb begin
    acc.valid = i_rst_n && i_reg_req.valid && !(i_reg_req.write && i_reg_req.strobe != 4'hF);
    acc.write = i_reg_req.write;
    acc.addr  = i_reg_req.addr[11:0];
    acc.wdata = i_reg_req.wdata;
  end


  // ===========================================================================
  // Event sources
  // ===========================================================================

  logic mem_ev_any;

  always_comb begin
    mem_ev_any = 1'b0;
    for (int b = 0; b < NUM_BANK; b++) mem_ev_any |= i_mem_ev[b].valid;
  end

  // RETRY also goes out every 16 cycles, so that a retry on a resource that
  // posts nothing when it frees (the divider) resumes within 16 cycles.
  assign retry_post = (tick_r == '0) || take_valid || abort_restart.valid || mem_ev_any;

  always_comb begin
    ev_set = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int d = 0; d < 2 * NUM_CHAN; d++) begin
        if (i_dfe_ev[d].valid && i_dfe_ev[d].group == group_r[c]) ev_set[c][i_dfe_ev[d].ev] = 1'b1;
      end
      for (int b = 0; b < NUM_BANK; b++) begin
        if (i_mem_ev[b].valid && i_mem_ev[b].group == group_r[c]) ev_set[c][i_mem_ev[b].ev] = 1'b1;
      end
      for (int k = 0; k < NUM_TIMER; k++) begin
        if (timer_fire[k] && timer_group[k] == group_r[c]) ev_set[c][int'(EV_TIMER0)+k] = 1'b1;
      end
      if (take_valid && take.ctx == CTX_W'(c)) begin
        ev_set[c][EV_JOB] = 1'b1;
        if (take.unit == UNIT_DMA) ev_set[c][EV_DMA] = 1'b1;
      end
      if ((i_ctl.post_valid && i_ctl.post_ctx == CTX_W'(c)) || i_post_mask[c])
        ev_set[c][EV_SW] = 1'b1;
      if (retry_post) ev_set[c][EV_RETRY] = 1'b1;
    end
  end

  always_comb begin
    for (int d = 0; d < 2 * NUM_CHAN; d++) begin
      detect[d].valid = i_dfe_ev[d].valid &&
                        (i_dfe_ev[d].ev == EV_DETECT0 || i_dfe_ev[d].ev == EV_DETECT1);
      detect[d].group = i_dfe_ev[d].group;
    end
    done_op.valid = i_ctl.done_valid;
    done_op.group = i_ctl.done_group;
  end

  // ===========================================================================
  // Contexts
  // ===========================================================================

  ak_sched_ctx u_ctx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctl       (i_ctl),
      .i_reg       (acc),
      .o_reg       (ans_ctx),
      .i_fault     (i_fault),
      .i_ev_set    (ev_set),
      .i_take_valid(take_valid),
      .i_take      (take),
      .i_park      (abort_park),
      .i_restart   (abort_restart),
      .o_group     (group_r),
      .o_group_next(group_next),
      .o_pc        (pc_r),
      .o_sp        (sp_r),
      .o_pending   (pending_r),
      .o_busy      (busy),
      .o_parked    (parked),
      .o_ready     (ready),
      .o_running   (running),
      .o_restart   (restart_r),
      .o_halt_pend (halt_pend_r),
      .o_step      (step_r),
      .o_irq_fault (irq_fault),
      .o_irq_debug (irq_debug)
  );

  // A context of a group with an accepted abort, after this cycle's
  // CTX_GROUP write
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++)
    doomed[c] = aborting[group_next[c]] || accepted[group_next[c]];
  end

  // ===========================================================================
  // Group table, abort, completions, timers, pick
  // ===========================================================================

  ak_sched_group u_group (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (now_r),
      .i_detect       (detect),
      .i_rearm_valid  (i_ctl.rearm_valid),
      .i_rearm_group  (i_ctl.rearm_group),
      .i_rearm_rel    (i_ctl.rearm_rel),
      .i_done         (done_op),
      .i_abort_first  (abort_first),
      .i_abort_restart(abort_restart),
      .i_abort_cause  (abort_cause),
      .i_aborting     (aborting),
      .i_reg          (acc),
      .o_reg          (ans_group),
      .o_reg_abort    (reg_abort_req),
      .o_miss         (miss_set),
      .o_armed        (grp_armed),
      .o_abs          (grp_abs),
      .o_epoch        (grp_epoch),
      .o_class        (grp_class),
      .o_prio         (grp_prio)
  );

  // The controller decides a request late in its cycle, so it is registered
  // here and taken one cycle later. The controller sends its own context's
  // epoch with every request. An abort instruction may name another group,
  // so SW requests take the named group's current epoch instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) abort_ctl_r <= '0;
    else abort_ctl_r <= i_abort_ctl;
  end

  always_comb begin
    abort_req[0] = abort_ctl_r;
    if (abort_ctl_r.cause == AC_SW) abort_req[0].epoch = grp_epoch[abort_ctl_r.group];
  end
  assign abort_req[1] = bounds_req;
  assign abort_req[2] = i_abort_dma;
  assign abort_req[3] = reg_abort_req;

  ak_sched_abort u_abort (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (abort_req),
      .i_miss    (miss_set),
      .i_epoch   (grp_epoch),
      .o_kill    (kill_seq),
      .i_kill_ack(i_kill_ack),
      .o_first   (abort_first),
      .o_park    (abort_park),
      .o_restart (abort_restart),
      .o_cause   (abort_cause),
      .o_rearm   (abort_rearm),
      .o_accepted(accepted),
      .o_aborting(aborting),
      .o_busy    (abort_busy)
  );

  ak_sched_cpl u_cpl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cpl_valid  (i_cpl_valid),
      .i_cpl        (i_cpl),
      .o_cpl_ready  (o_cpl_ready),
      .i_epoch      (grp_epoch),
      .i_abort_first(abort_first),
      .o_take_valid (take_valid),
      .o_take       (take),
      .o_cpl_valid  (cpl_valid_seq),
      .o_cpl        (o_cpl),
      .o_bounds     (bounds_req)
  );

  ak_sched_timer u_timer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_reg  (acc),
      .o_reg  (ans_timer),
      .o_fire (timer_fire),
      .o_group(timer_group)
  );

  ak_sched_pick u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx_group  (group_r),
      .i_ready      (ready & ~doomed_r),
      .i_running    (running & ~doomed_r),
      .i_armed      (grp_armed),
      .i_abs        (grp_abs),
      .i_class      (grp_class),
      .i_prio       (grp_prio),
      .o_pick1_valid(pick1_valid),
      .o_pick1_ctx  (pick1_ctx),
      .o_pick2_valid(pick2_valid),
      .o_pick2_ctx  (pick2_ctx),
      .o_run_first  (run_first)
  );

  // The abort mask reaches the pick one cycle late, so that no input feeds
  // the pairwise stage. Choices that a park overtook are dropped here, from
  // registers only.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) doomed_r <= '0;
    else doomed_r <= doomed;
  end

  always_comb begin
    o_sched.pick1_valid = pick1_valid && !parked[pick1_ctx];
    o_sched.pick1_ctx   = pick1_ctx;
    o_sched.pick2_valid = pick2_valid && !parked[pick2_ctx];
    o_sched.pick2_ctx   = pick2_ctx;
    o_sched.run_first   = run_first && ((running & parked) == '0);
  end

  // ===========================================================================
  // Controller view
  // ===========================================================================

  always_comb begin
    o_sched.ready      = ready;
    o_sched.park       = parked;
    o_sched.restart    = i_rst_n ? restart_r : '0;
    o_sched.restart_pc = pc_r;
    o_sched.restart_sp = sp_r;
    o_sched.group      = group_r;
    o_sched.pending    = pending_r;
    o_sched.busy       = busy;
    o_sched.halt_req   = halt_pend_r;
    o_sched.step       = step_r;
    o_sched.now        = now_r;
    for (int c = 0; c < NUM_CTX; c++) begin
      o_sched.epoch[c]    = grp_epoch[group_r[c]];
      o_sched.armed[c]    = grp_armed[group_r[c]];
      o_sched.deadline[c] = grp_abs[group_r[c]];
    end
  end

  // Handshake outputs are held idle in the cycle in which reset is sampled
  always_comb begin
    o_kill       = kill_seq;
    o_kill.valid = kill_seq.valid && i_rst_n;
  end

  assign o_cpl_valid    = cpl_valid_seq && i_rst_n;
  assign o_rearm_valid  = abort_rearm.valid && i_rst_n;
  assign o_rearm_groups = abort_rearm.groups;
  assign o_time         = now_r;
  assign o_quiet        = !abort_busy && (busy == '0);

  always_comb begin
    o_abort_trace.first_valid    = abort_first.valid && i_rst_n;
    o_abort_trace.first_groups   = abort_first.groups;
    o_abort_trace.cause          = abort_cause;
    o_abort_trace.restart_valid  = abort_restart.valid && i_rst_n;
    o_abort_trace.restart_groups = abort_restart.groups;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_irq_set <= '0;
    end else begin
      o_irq_set            <= '0;
      o_irq_set[IRQ_ABORT] <= abort_restart.valid;
      o_irq_set[IRQ_MISS]  <= miss_set != '0;
      o_irq_set[IRQ_FAULT] <= irq_fault;
      o_irq_set[IRQ_DEBUG] <= irq_debug;
    end
  end


  // ===========================================================================
  // Register response, one cycle after the request
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_err_r   <= 1'b0;
      rsp_data_r  <= '0;
    end else begin
      rsp_valid_r <= i_reg_req.valid;
      rsp_err_r   <= 1'b0;
      rsp_data_r  <= '0;
      if (!acc.valid) begin
        rsp_err_r <= i_reg_req.valid;
      end else if (ans_ctx.hit) begin
        rsp_err_r  <= ans_ctx.err;
        rsp_data_r <= ans_ctx.err ? '0 : ans_ctx.rdata;
      end else if (ans_group.hit) begin
        rsp_err_r  <= ans_group.err;
        rsp_data_r <= ans_group.err ? '0 : ans_group.rdata;
      end else if (ans_timer.hit) begin
        rsp_err_r  <= ans_timer.err;
        rsp_data_r <= ans_timer.err ? '0 : ans_timer.rdata;
      end else begin
        rsp_err_r <= 1'b1;
      end
    end
  end

  assign o_reg_rsp.ready  = i_rst_n;
  assign o_reg_rsp.rvalid = rsp_valid_r && i_rst_n;
  assign o_reg_rsp.rdata  = rsp_data_r;
  assign o_reg_rsp.err    = rsp_err_r;

  // Fields read elsewhere: the breakpoint context goes to the fault record,
  // and the completion body goes to the result slots.
  logic unused;
  assign unused = ^{i_ctl.bp_ctx, take};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(running));
`endif
endmodule
