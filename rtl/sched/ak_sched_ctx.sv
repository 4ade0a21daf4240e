// =============================================================================
// ak_sched_ctx.sv : context states, events, job counts and registers
// =============================================================================

module ak_sched_ctx
  import ak_pkg::*;
  import ak_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Controller
    input ctl2sched_t i_ctl,

    // Context registers
    input  reg_acc_t                 i_reg,
    output reg_ans_t                 o_reg,
    input  fault_rec_t [NUM_CTX-1:0] i_fault,

    // Events and completions
    input logic [NUM_CTX-1:0][NUM_EVENT-1:0] i_ev_set,
    input logic                              i_take_valid,
    input cpl_t                              i_take,

    // Abort steps
    input group_set_t i_park,
    input group_set_t i_restart,

    // Context table
    output logic [NUM_CTX-1:0][  GROUP_W-1:0] o_group,
    output logic [NUM_CTX-1:0][  GROUP_W-1:0] o_group_next,
    output logic [NUM_CTX-1:0][     XLEN-1:0] o_pc,
    output logic [NUM_CTX-1:0][     XLEN-1:0] o_sp,
    output logic [NUM_CTX-1:0][NUM_EVENT-1:0] o_pending,
    output logic [NUM_CTX-1:0][ NUM_UNIT-1:0] o_busy,
    output logic [NUM_CTX-1:0]                o_parked,
    output logic [NUM_CTX-1:0]                o_ready,
    output logic [NUM_CTX-1:0]                o_running,
    output logic [NUM_CTX-1:0]                o_restart,
    output logic [NUM_CTX-1:0]                o_halt_pend,
    output logic [NUM_CTX-1:0]                o_step,
    output logic                              o_irq_fault,
    output logic                              o_irq_debug
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  ctx_state_e [NUM_CTX-1:0] state_r, state_nxt;
  logic [NUM_CTX-1:0][NUM_EVENT-1:0] wait_mask_r, wait_mask_nxt;
  logic [NUM_CTX-1:0][NUM_UNIT-1:0] wait_units_r, wait_units_nxt;
  logic [NUM_CTX-1:0] on_units_r, on_units_nxt;
  logic [NUM_CTX-1:0][NUM_EVENT-1:0] pending_r, pending_nxt;
  logic [NUM_CTX-1:0][NUM_UNIT-1:0][JOBCNT_W-1:0] jobs_r, jobs_nxt;
  logic [NUM_CTX-1:0] halt_pend_r, halt_pend_nxt;
  logic [NUM_CTX-1:0] step_r, step_nxt;
  logic [NUM_CTX-1:0] restart_r, restart_nxt;
  logic   [  NUM_CTX-1:0][  GROUP_W-1:0] group_r;
  logic   [  NUM_CTX-1:0][  GROUP_W-1:0] group_next;
  logic   [  NUM_CTX-1:0][     XLEN-1:0] pc_r;
  logic   [  NUM_CTX-1:0][     XLEN-1:0] sp_r;
  logic   [  NUM_CTX-1:0][NUM_EVENT-1:0] wake_r;
  logic   [  NUM_CTX-1:0][     XLEN-1:0] cycles_r;
  logic                                  cycles_wr_r;
  logic   [    CTX_W-1:0]                cycles_ctx_r;
  logic   [     XLEN-1:0]                cycles_data_r;
  logic   [  NUM_CTX-1:0]                parked;
  logic   [  NUM_CTX-1:0]                ready;
  logic   [  NUM_CTX-1:0]                running;
  logic   [  NUM_CTX-1:0][ NUM_UNIT-1:0] busy;
  logic   [  NUM_CTX-1:0][NUM_EVENT-1:0] ev_clear;
  logic                                  irq_fault;
  logic                                  irq_debug;

  // Controller records of the previous cycle
  logic                                  leave_r;
  logic   [    CTX_W-1:0]                leave_ctx_r;
  leave_e                                leave_kind_r;
  logic   [NUM_EVENT-1:0]                leave_mask_r;
  logic   [ NUM_UNIT-1:0]                leave_units_r;
  logic                                  bp_hit_r;
  logic                                  run_r;
  logic   [    CTX_W-1:0]                run_ctx_r;

  // Commands of the previous cycle that a registered record may meet
  logic [NUM_CTX-1:0] withdrawn_r, withdrawn_nxt;
  logic [NUM_CTX-1:0] halt_before_r, halt_before_nxt;
  logic [NUM_CTX-1:0] cmd_halt_r, cmd_halt_nxt;
  logic [NUM_CTX-1:0] cmd_release_r, cmd_release_nxt;
  logic [NUM_CTX-1:0] cmd_step_r, cmd_step_nxt;
  logic [NUM_CTX-1:0] held_r, held_nxt;
  logic [NUM_CTX-1:0] held_step_r, held_step_nxt;
  logic [NUM_CTX-1:0] held_pend_r, held_pend_nxt;
  logic                                    irq_halt;

  // Current view, the state with the registered records applied
  ctx_state_e [NUM_CTX-1:0]                state_v;
  logic       [NUM_CTX-1:0][NUM_EVENT-1:0] wait_mask_v;
  logic       [NUM_CTX-1:0][ NUM_UNIT-1:0] wait_units_v;
  logic       [NUM_CTX-1:0]                on_units_v;
  logic       [NUM_CTX-1:0]                halt_pend_v;
  logic       [NUM_CTX-1:0]                step_v;

  // ===========================================================================
  // Register decode
  // ===========================================================================

  reg_acc_t                                acc;
  reg_ans_t                                ans_ctx;

  assign acc   = i_reg;
  assign o_reg = ans_ctx;

  logic             ctx_hit;
  logic [     11:0] ctx_off;
  logic [CTX_W-1:0] reg_ctx;
  logic [      5:0] reg_off;
  logic             ctrl_wr;
  logic             pc_wr;
  logic             sp_wr;
  logic             group_wr;
  logic             wake_wr;
  logic             cycles_wr;

  assign ctx_off   = acc.addr - REG_CTX_OFF;
  assign ctx_hit   = acc.valid && (acc.addr[11:8] == 4'h1 || acc.addr[11:8] == 4'h2);
  assign reg_ctx   = ctx_off[8:6];
  assign reg_off   = ctx_off[5:0];
  assign ctrl_wr   = ctx_hit && acc.write && (reg_off == CTX_CTRL);
  assign pc_wr     = ctx_hit && acc.write && (reg_off == CTX_PC);
  assign sp_wr     = ctx_hit && acc.write && (reg_off == CTX_SP);
  assign group_wr  = ctx_hit && acc.write && (reg_off == CTX_GROUP);
  assign wake_wr   = ctx_hit && acc.write && (reg_off == CTX_WAKE);
  assign cycles_wr = ctx_hit && acc.write && (reg_off == CTX_CYCLES);

  always_comb begin
    group_next = group_r;
    if (group_wr) group_next[reg_ctx] = acc.wdata[GROUP_W-1:0];
  end

  always_comb begin
    ev_clear = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_ctl.ev_clear_valid && i_ctl.ev_clear_ctx == CTX_W'(c))
        ev_clear[c] = i_ctl.ev_clear_mask;
    end
  end

  // ===========================================================================
  // Context state
  // ===========================================================================

  // The controller decides a leave or a run late in its cycle, so both are
  // registered here and applied in the next cycle. Everything that the unit
  // shows comes from the view with them applied, which is the state that
  // taking them at their own edge would have given.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leave_r       <= 1'b0;
      bp_hit_r      <= 1'b0;
      run_r         <= 1'b0;
      withdrawn_r   <= '0;
      halt_before_r <= '0;
      cmd_halt_r    <= '0;
      cmd_release_r <= '0;
      cmd_step_r    <= '0;
      held_r        <= '0;
      held_step_r   <= '0;
      held_pend_r   <= '0;
    end else begin
      leave_r       <= i_ctl.leave_valid;
      bp_hit_r      <= i_ctl.bp_hit;
      run_r         <= i_ctl.run_valid;
      withdrawn_r   <= withdrawn_nxt;
      halt_before_r <= halt_before_nxt;
      cmd_halt_r    <= cmd_halt_nxt;
      cmd_release_r <= cmd_release_nxt;
      cmd_step_r    <= cmd_step_nxt;
      held_r        <= held_nxt;
      held_step_r   <= held_step_nxt;
      held_pend_r   <= held_pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    leave_ctx_r   <= i_ctl.leave_ctx;
    leave_kind_r  <= i_ctl.leave_kind;
    leave_mask_r  <= i_ctl.leave_mask;
    leave_units_r <= i_ctl.leave_units;
    run_ctx_r     <= i_ctl.run_ctx;
  end

  always_comb begin
    state_v      = state_r;
    wait_mask_v  = wait_mask_r;
    wait_units_v = wait_units_r;
    on_units_v   = on_units_r;
    halt_pend_v  = halt_pend_r;
    step_v       = step_r;
    irq_fault    = 1'b0;
    irq_debug    = bp_hit_r;

    for (int c = 0; c < NUM_CTX; c++) begin
      // leave from the controller
      if (leave_r && leave_ctx_r == CTX_W'(c) && state_r[c] == CS_RUNNING) begin
        if (leave_kind_r == LV_FAULT) begin
          state_v[c]     = CS_WAITING;
          wait_mask_v[c] = '0;
          on_units_v[c]  = 1'b0;
          irq_fault      = 1'b1;
        end else if (step_r[c] || (leave_kind_r == LV_HALT && bp_hit_r) ||
                     (!withdrawn_r[c] && (halt_before_r[c] || leave_kind_r == LV_HALT))) begin
          state_v[c]     = CS_HALTED;
          halt_pend_v[c] = 1'b0;
          step_v[c]      = 1'b0;
          irq_debug      = 1'b1;
        end else begin
          // a halt withdrawn by RESUME in the cycle of the leave leaves as a yield
          case (leave_kind_r)
            LV_YIELD, LV_HALT: state_v[c] = CS_READY;
            LV_VWAIT: begin
              state_v[c]      = CS_WAITING;
              wait_units_v[c] = leave_units_r;
              on_units_v[c]   = 1'b1;
            end
            default: begin
              state_v[c]     = CS_WAITING;
              wait_mask_v[c] = leave_mask_r;
              on_units_v[c]  = 1'b0;
            end
          endcase
        end

        // A CTX_CTRL write in the cycle of the leave met the context RUNNING,
        // so its HALT only set the pending bit. The leave takes the request as
        // it stood before the write, and the write is applied again after the
        // leave unless the leave itself halted the context.
        if (state_v[c] != CS_HALTED && cmd_halt_r[c]) begin
          state_v[c]     = cmd_release_r[c] ? CS_READY : CS_HALTED;
          halt_pend_v[c] = 1'b0;
          step_v[c]      = cmd_step_r[c];
          irq_debug      = 1'b1;
        end
      end

      // controller starts issuing from the context. A HALT written in the
      // cycle of the run met a context that was already running, so it only
      // leaves a pending halt (unless RESUME came with it) and no DEBUG pulse.
      if (run_r && run_ctx_r == CTX_W'(c)) begin
        if (held_r[c]) begin
          state_v[c]     = CS_RUNNING;
          halt_pend_v[c] = held_pend_r[c];
          step_v[c]      = held_step_r[c];
        end else if (state_v[c] == CS_READY) begin
          state_v[c] = CS_RUNNING;
        end
      end
      if (held_r[c] && !(run_r && run_ctx_r == CTX_W'(c))) irq_debug = 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      parked[c]  = i_park.valid && i_park.groups[group_r[c]];
      ready[c]   = (state_v[c] == CS_READY) && !parked[c];
      running[c] = (state_v[c] == CS_RUNNING);
      for (int u = 0; u < NUM_UNIT; u++) busy[c][u] = (jobs_r[c][u] != '0);
    end
  end

  always_comb begin
    state_nxt       = state_v;
    wait_mask_nxt   = wait_mask_v;
    wait_units_nxt  = wait_units_v;
    on_units_nxt    = on_units_v;
    halt_pend_nxt   = halt_pend_v;
    step_nxt        = step_v;
    restart_nxt     = '0;
    withdrawn_nxt   = '0;
    halt_before_nxt = halt_pend_v;
    cmd_halt_nxt    = '0;
    cmd_release_nxt = '0;
    cmd_step_nxt    = '0;
    held_nxt        = '0;
    held_step_nxt   = '0;
    held_pend_nxt   = '0;
    irq_halt        = 1'b0;

    for (int c = 0; c < NUM_CTX; c++) begin
      logic [3:0] ctrl;
      logic       to_halt;
      ctrl    = (ctrl_wr && reg_ctx == CTX_W'(c)) ? acc.wdata[3:0] : 4'd0;
      to_halt = 1'b0;

      cmd_halt_nxt[c]    = ctrl[CTRL_HALT];
      cmd_release_nxt[c] = ctrl[CTRL_RESUME] || ctrl[CTRL_STEP];
      cmd_step_nxt[c]    = ctrl[CTRL_STEP] && !ctrl[CTRL_RESUME];

      if (i_restart.valid && i_restart.groups[group_r[c]]) begin
        // abort restart of a started context
        if (state_v[c] != CS_IDLE) begin
          state_nxt[c]     = CS_WAITING;
          wait_mask_nxt[c] = wake_r[c];
          on_units_nxt[c]  = 1'b0;
          restart_nxt[c]   = 1'b1;
        end
        halt_pend_nxt[c] = 1'b0;
        step_nxt[c]      = 1'b0;
      end else if (parked[c]) begin
        // parked contexts wait for the restart
        if (state_v[c] == CS_READY || state_v[c] == CS_RUNNING || state_v[c] == CS_WAITING) begin
          state_nxt[c]     = CS_WAITING;
          wait_mask_nxt[c] = '0;
          on_units_nxt[c]  = 1'b0;
        end
      end else begin
        // run control
        if (ctrl[CTRL_START] && (state_nxt[c] == CS_IDLE || state_nxt[c] == CS_HALTED)) begin
          state_nxt[c]   = CS_READY;
          restart_nxt[c] = 1'b1;
        end
        if (ctrl[CTRL_HALT]) begin
          if (state_nxt[c] == CS_READY || state_nxt[c] == CS_WAITING) to_halt = 1'b1;
          else if (state_nxt[c] == CS_RUNNING) halt_pend_nxt[c] = 1'b1;
        end
        if (to_halt) begin
          // the DEBUG pulse of a READY context waits for a run of this cycle
          held_nxt[c]      = state_v[c] == CS_READY;
          held_step_nxt[c] = step_nxt[c];
          held_pend_nxt[c] = !ctrl[CTRL_RESUME];
          irq_halt         = irq_halt || state_v[c] != CS_READY;
          state_nxt[c]     = CS_HALTED;
          halt_pend_nxt[c] = 1'b0;
          step_nxt[c]      = 1'b0;
        end

        // RESUME and STEP act on a context halted before this cycle or by
        // this write's HALT. A leave of this cycle is applied in the next,
        // so RESUME withdraws the halt that it may carry, and the view takes
        // the whole write again after the leave. STEP after RESUME finds the
        // context READY and is ignored.
        if ((ctrl[CTRL_RESUME] || ctrl[CTRL_STEP]) && state_nxt[c] == CS_HALTED) begin
          state_nxt[c] = CS_READY;
          step_nxt[c]  = ctrl[CTRL_STEP] && !ctrl[CTRL_RESUME];
        end else if (ctrl[CTRL_RESUME]) begin
          withdrawn_nxt[c] = halt_pend_v[c];
          halt_pend_nxt[c] = 1'b0;
        end

        // wake
        if (state_v[c] == CS_WAITING && state_nxt[c] == CS_WAITING) begin
          if (on_units_v[c] ? ((busy[c] & wait_units_v[c]) == '0)
                            : ((pending_r[c] & wait_mask_v[c]) != '0)) begin
            state_nxt[c] = CS_READY;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Pending events and outstanding jobs
  // ===========================================================================

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic wipe;
      wipe           = restart_nxt[c] || (i_restart.valid && i_restart.groups[group_r[c]]);
      pending_nxt[c] = wipe ? '0 : ((pending_r[c] & ~ev_clear[c]) | i_ev_set[c]);
      for (int u = 0; u < NUM_UNIT; u++) begin
        logic inc;
        logic dec;
        inc = i_ctl.issue_valid && i_ctl.issue_ctx == CTX_W'(c) && i_ctl.issue_unit == unit_e'(u);
        dec = i_take_valid && i_take.ctx == CTX_W'(c) && i_take.unit == unit_e'(u);
        if (i_restart.valid && i_restart.groups[group_r[c]]) jobs_nxt[c][u] = '0;
        else jobs_nxt[c][u] = jobs_r[c][u] + JOBCNT_W'(inc) - JOBCNT_W'(dec);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= {NUM_CTX{CS_IDLE}};
      wait_mask_r   <= '0;
      wait_units_r  <= '0;
      on_units_r    <= '0;
      pending_r     <= '0;
      jobs_r        <= '0;
      halt_pend_r   <= '0;
      step_r        <= '0;
      restart_r     <= '0;
      group_r       <= '0;
      pc_r          <= '0;
      sp_r          <= '0;
      wake_r        <= '0;
      cycles_r      <= '0;
      cycles_wr_r   <= 1'b0;
      cycles_ctx_r  <= '0;
      cycles_data_r <= '0;
    end else begin
      state_r       <= state_nxt;
      wait_mask_r   <= wait_mask_nxt;
      wait_units_r  <= wait_units_nxt;
      on_units_r    <= on_units_nxt;
      pending_r     <= pending_nxt;
      jobs_r        <= jobs_nxt;
      halt_pend_r   <= halt_pend_nxt;
      step_r        <= step_nxt;
      restart_r     <= restart_nxt;
      // A CTX_CYCLES write is applied one cycle late, with that cycle's count
      // added, so that the register port stays off the incrementers. The register
      // engine cannot read the count in between.
      cycles_wr_r   <= cycles_wr;
      cycles_ctx_r  <= reg_ctx;
      cycles_data_r <= acc.wdata;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (cycles_wr_r && cycles_ctx_r == CTX_W'(c)) begin
          cycles_r[c] <= cycles_data_r + XLEN'(running[c]);
        end else if (running[c]) begin
          cycles_r[c] <= cycles_r[c] + 1'b1;
        end
      end
      if (pc_wr) pc_r[reg_ctx] <= acc.wdata;
      if (sp_wr) sp_r[reg_ctx] <= acc.wdata;
      if (group_wr) group_r[reg_ctx] <= acc.wdata[GROUP_W-1:0];
      if (wake_wr) wake_r[reg_ctx] <= acc.wdata[NUM_EVENT-1:0];
    end
  end

  // ===========================================================================
  // Context register read
  // ===========================================================================

  always_comb begin
    ans_ctx.hit   = ctx_hit;
    ans_ctx.err   = 1'b0;
    ans_ctx.rdata = '0;
    case (reg_off)
      CTX_CTRL: ans_ctx.rdata = '0;
      CTX_STATUS:
      ans_ctx.rdata = {
        18'd0,
        busy[reg_ctx],
        on_units_v[reg_ctx],
        parked[reg_ctx],
        step_v[reg_ctx],
        halt_pend_v[reg_ctx],
        1'b0,
        state_v[reg_ctx]
      };
      CTX_PC: ans_ctx.rdata = pc_r[reg_ctx];
      CTX_SP: ans_ctx.rdata = sp_r[reg_ctx];
      CTX_GROUP: ans_ctx.rdata = {27'd0, group_r[reg_ctx]};
      CTX_WAKE: ans_ctx.rdata = {16'd0, wake_r[reg_ctx]};
      CTX_CYCLES: ans_ctx.rdata = cycles_r[reg_ctx];
      CTX_EVENTS: ans_ctx.rdata = {wait_mask_v[reg_ctx], pending_r[reg_ctx]};
      CTX_FAULT_CAUSE: ans_ctx.rdata = {28'd0, i_fault[reg_ctx].cause};
      CTX_FAULT_PC: ans_ctx.rdata = i_fault[reg_ctx].pc;
      CTX_FAULT_VALUE: ans_ctx.rdata = i_fault[reg_ctx].value;
      CTX_JOBS: ans_ctx.rdata = {8'd0, jobs_r[reg_ctx]};
      default: ans_ctx.err = ctx_hit;
    endcase
    if (ctx_hit && acc.write &&
        (reg_off == CTX_STATUS || reg_off == CTX_EVENTS || reg_off == CTX_FAULT_CAUSE ||
         reg_off == CTX_FAULT_PC || reg_off == CTX_FAULT_VALUE || reg_off == CTX_JOBS)) begin
      ans_ctx.err = 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_group      = group_r;
  assign o_group_next = group_next;
  assign o_pc         = pc_r;
  assign o_sp         = sp_r;
  assign o_pending    = pending_r;
  assign o_busy       = busy;
  assign o_parked     = parked;
  assign o_ready      = ready;
  assign o_running    = running;
  assign o_restart    = restart_r;
  assign o_halt_pend  = halt_pend_v;
  assign o_step       = step_v;
  assign o_irq_fault  = irq_fault;
  assign o_irq_debug  = irq_debug || irq_halt;

  // Fields that other parts of the scheduler act on
  logic unused;
  assign unused = ^{i_ctl.bp_ctx, i_ctl.post_valid, i_ctl.post_ctx, i_ctl.done_valid,
                    i_ctl.done_group, i_ctl.rearm_valid, i_ctl.rearm_group, i_ctl.rearm_rel,
                    ctx_off[11:9], i_take.group, i_take.epoch, i_take.slot, i_take.status,
                    i_take.result};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(running));
  a_run_needs_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctl.run_valid |-> ready[i_ctl.run_ctx]);
  // Checks that look back need $past(i_rst_n), because $past after a reset of
  // one cycle returns the value from before it
  a_parked_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      |parked
  ) && |parked |-> (parked & ready) == '0);
  for (genvar gc = 0; gc < NUM_CTX; gc++) begin : g_ctx
    for (genvar gu = 0; gu < NUM_UNIT; gu++) begin : g_unit
      a_jobs_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_take_valid && i_take.ctx == CTX_W'(gc) && i_take.unit == unit_e'(gu) |-> jobs_r[gc][gu] != '0
        || (i_ctl.issue_valid && i_ctl.issue_ctx == CTX_W'(gc) && i_ctl.issue_unit == unit_e'(gu)));
      a_jobs_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        jobs_r[gc][gu] == '1 |-> !(i_ctl.issue_valid && i_ctl.issue_ctx == CTX_W'(gc) &&
                                 i_ctl.issue_unit == unit_e'(gu)));
    end
  end
`endif


endmodule
