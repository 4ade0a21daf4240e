// =============================================================================
// ak_fv_runctl.sv : ak_sched run control harness, two contexts
// =============================================================================

module ak_fv_runctl
  import ak_pkg::*;
  import ak_sched_pkg::*;
#(
    parameter int unsigned ACK_MAX = 20
) (
    input logic i_clk,
    input logic i_rst_n,

    // Controller
    input logic       i_leave_valid,
    input logic [2:0] i_leave_kind,
    input logic       i_leave_ctx,
    input logic [1:0] i_leave_mask,
    input logic       i_bp_hit,
    input logic       i_run_valid,
    input logic       i_run_ctx,
    input logic       i_post_valid,
    input logic       i_post_ctx,

    // CTX_CTRL writes and CTX_STATUS reads of contexts 0 and 1
    input logic       i_reg_valid,
    input logic       i_reg_read,
    input logic       i_reg_index,
    input logic [3:0] i_reg_ctrl,

    // Abort instruction naming group 0 or 1
    input logic i_abort_valid,
    input logic i_abort_group,

    // Kill acknowledges
    input logic [NUM_KILL_ACK-1:0] i_kill_ack
);

  localparam int unsigned NC = 2;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  ctl2sched_t                 ctl;
  sched2ctl_t                 sched;
  abort_req_t                 abort_ctl;
  bus_req_t                   reg_req;
  bus_rsp_t                   reg_rsp;
  kill_t                      kill;
  logic       [NUM_UNIT-1:0]  cpl_ready;
  logic                       cpl_valid;
  cpl_t                       cpl;
  logic                       rearm_valid;
  logic       [NUM_GROUP-1:0] rearm_groups;
  logic       [  NUM_IRQ-1:0] irq_set;
  logic       [   TIME_W-1:0] now;
  logic                       quiet;

  always_comb begin
    ctl             = '0;
    ctl.leave_valid = i_leave_valid;
    ctl.leave_kind  = leave_e'(i_leave_kind);
    ctl.leave_ctx   = CTX_W'(i_leave_ctx);
    ctl.leave_mask  = NUM_EVENT'({i_leave_mask[1], 7'd0, i_leave_mask[0]}) << EV_SW;
    ctl.bp_hit      = i_bp_hit;
    ctl.bp_ctx      = CTX_W'(i_leave_ctx);
    ctl.run_valid   = i_run_valid;
    ctl.run_ctx     = CTX_W'(i_run_ctx);
    ctl.post_valid  = i_post_valid;
    ctl.post_ctx    = CTX_W'(i_post_ctx);

    reg_req         = '0;
    reg_req.valid   = i_reg_valid;
    reg_req.write   = !i_reg_read;
    reg_req.strobe  = 4'hF;
    reg_req.wdata   = XLEN'(i_reg_ctrl);
    reg_req.addr    = REG_BASE + ADDR_W'(REG_CTX_OFF) + ADDR_W'({i_reg_index, 6'h00}) +
                      (i_reg_read ? ADDR_W'(CTX_STATUS) : ADDR_W'(CTX_CTRL));

    // the abort instruction is taken with the named group's current epoch
    abort_ctl       = '0;
    abort_ctl.valid = i_abort_valid;
    abort_ctl.group = GROUP_W'(i_abort_group);
    abort_ctl.cause = AC_SW;
  end

  ak_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctl         (ctl),
      .o_sched       (sched),
      .i_abort_ctl   (abort_ctl),
      .i_fault       ('0),
      .i_abort_dma   ('0),
      .i_dfe_ev      ('0),
      .i_mem_ev      ('0),
      .i_cpl_valid   ('0),
      .i_cpl         ('0),
      .o_cpl_ready   (cpl_ready),
      .o_cpl_valid   (cpl_valid),
      .o_cpl         (cpl),
      .o_kill        (kill),
      .i_kill_ack    (i_kill_ack),
      .o_rearm_valid (rearm_valid),
      .o_rearm_groups(rearm_groups),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .i_post_mask   ('0),
      .o_irq_set     (irq_set),
      .o_time        (now),
      .o_quiet       (quiet)
  );

  // ===========================================================================
  // Controller view
  // ===========================================================================

  // The context that the controller issues from, as its own records give it.
  // A park takes the context off the controller, which sends nothing more
  // for it.
  logic             init_done_r = 1'b0;
  logic             active_r;
  logic             active_ctx_r;
  logic [      6:0] kill_len_r;
  logic [ NC-1:0]   running;

  always_ff @(posedge i_clk) begin
    init_done_r <= 1'b1;
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      active_ctx_r <= 1'b0;
      kill_len_r   <= '0;
    end else begin
      if (i_run_valid) begin
        active_r     <= 1'b1;
        active_ctx_r <= i_run_ctx;
      end else if (i_leave_valid || (active_r && sched.park[CTX_W'(active_ctx_r)])) begin
        active_r <= 1'b0;
      end
      if (!kill.valid) kill_len_r <= '0;
      else if (kill_len_r != '1) kill_len_r <= kill_len_r + 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < NC; c++) running[c] = active_r && active_ctx_r == 1'(c);
  end

  // ===========================================================================
  // Cases of the run control rule
  // ===========================================================================

  // A RUNNING context with no halt pending and no step leaves with a kind
  // that does not halt it, and CTX_CTRL is written in the same cycle. The
  // leave applies first, then HALT, then RESUME and STEP, so HALT with
  // RESUME or STEP ends READY (with the step flag for STEP) and HALT alone
  // ends HALTED. With both RESUME and STEP the STEP finds the context READY
  // and is ignored, which the task order holds apart.
  logic [NC-1:0] write_ctrl;
  logic [NC-1:0] read_status;
  logic [NC-1:0] plain_leave;
  logic [NC-1:0] clean;
  logic [NC-1:0] halt_go;
  logic [NC-1:0] halt_go_step;
  logic [NC-1:0] halt_go_both;
  logic [NC-1:0] halt_stop;
  logic [NC-1:0] halt_go_r;
  logic [NC-1:0] halt_go_step_r;
  logic [NC-1:0] halt_go_both_r;
  logic [NC-1:0] halt_stop_r;
  logic [NC-1:0] read_ready_r;
  logic [NC-1:0] read_step_r;
  logic [NC-1:0] read_both_r;
  logic [NC-1:0] read_halted_r;
  logic [NC-1:0] halting_leave;
  logic [NC-1:0] halting_none;
  logic [NC-1:0] halting_step;
  logic [NC-1:0] halting_start;
  logic [NC-1:0] halting_none_r;
  logic [NC-1:0] halting_step_r;
  logic [NC-1:0] halting_start_r;
  logic [NC-1:0] run_halt;
  logic [NC-1:0] run_resume;
  logic [NC-1:0] run_halt_r;
  logic [NC-1:0] run_resume_r;
  logic [NC-1:0] ignored;
  logic [NC-1:0] withdrawn;
  logic [NC-1:0] ignored_r;
  logic [NC-1:0] withdrawn_r;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      write_ctrl[c]   = i_reg_valid && reg_rsp.ready && !i_reg_read && i_reg_index == 1'(c);
      read_status[c]  = i_reg_valid && reg_rsp.ready && i_reg_read && i_reg_index == 1'(c);
      plain_leave[c]  = i_leave_valid && i_leave_ctx == 1'(c) && !i_bp_hit &&
                        i_leave_kind inside {3'(LV_YIELD), 3'(LV_WAIT), 3'(LV_VWAIT), 3'(LV_RETRY)};
      clean[c]        = running[c] && !sched.halt_req[c] && !sched.step[c] && !sched.park[c];
      halt_go[c]      = clean[c] && plain_leave[c] && write_ctrl[c] && i_reg_ctrl[CTRL_HALT] &&
                        (i_reg_ctrl[CTRL_RESUME] || i_reg_ctrl[CTRL_STEP]);
      halt_go_step[c] = i_reg_ctrl[CTRL_STEP] && !i_reg_ctrl[CTRL_RESUME];
      halt_go_both[c] = i_reg_ctrl[CTRL_STEP] && i_reg_ctrl[CTRL_RESUME];
      halt_stop[c]    = clean[c] && plain_leave[c] && write_ctrl[c] && i_reg_ctrl[CTRL_HALT] &&
                        !i_reg_ctrl[CTRL_RESUME] && !i_reg_ctrl[CTRL_STEP];

      // Leaves that halt the context. Apart from the withdrawal by RESUME, a
      // write in their cycle has no effect, STEP and START included.
      halting_leave[c] = running[c] && !sched.park[c] && i_leave_valid && i_leave_ctx == 1'(c) &&
                         i_leave_kind != 3'(LV_FAULT) &&
                         (sched.halt_req[c] || sched.step[c] || i_bp_hit || i_leave_kind == 3'(LV_HALT));
      halting_none[c]  = halting_leave[c] && write_ctrl[c] &&
                         !(i_reg_ctrl[CTRL_RESUME] && sched.halt_req[c] && !sched.step[c] && !i_bp_hit);
      halting_step[c]  = halting_none[c] && sched.halt_req[c] && !sched.step[c] && plain_leave[c] &&
                         i_reg_ctrl[CTRL_STEP] && !i_reg_ctrl[CTRL_RESUME] && !i_reg_ctrl[CTRL_START];
      halting_start[c] = halting_none[c] && i_reg_ctrl == 4'b0001;

      // HALT to a RUNNING context that does not leave sets a pending halt,
      // and RESUME withdraws it
      run_halt[c]   = running[c] && !sched.park[c] && !(i_leave_valid && i_leave_ctx == 1'(c)) &&
                      write_ctrl[c] && i_reg_ctrl[CTRL_HALT] && !i_reg_ctrl[CTRL_RESUME];
      run_resume[c] = running[c] && !sched.park[c] && !(i_leave_valid && i_leave_ctx == 1'(c)) &&
                      sched.halt_req[c] && write_ctrl[c] && i_reg_ctrl[CTRL_RESUME] &&
                      !i_reg_ctrl[CTRL_HALT];

      // RESUME or STEP at a leave that halts for a step, a breakpoint or an
      // ebreak is ignored, and RESUME at a yield or halt leave taken for a
      // pending halt withdraws it first, so the context is READY
      ignored[c]   = running[c] && !sched.park[c] && i_leave_valid && i_leave_ctx == 1'(c) &&
                     i_leave_kind != 3'(LV_FAULT) &&
                     (sched.step[c] || i_bp_hit || (i_leave_kind == 3'(LV_HALT) && !sched.halt_req[c])) &&
                     write_ctrl[c] && !i_reg_ctrl[CTRL_START] &&
                     (i_reg_ctrl[CTRL_RESUME] || i_reg_ctrl[CTRL_STEP]);
      withdrawn[c] = running[c] && !sched.park[c] && i_leave_valid && i_leave_ctx == 1'(c) &&
                     sched.halt_req[c] && !sched.step[c] && !i_bp_hit &&
                     i_leave_kind inside {3'(LV_YIELD), 3'(LV_HALT)} && write_ctrl[c] &&
                     i_reg_ctrl == 4'b0100;
    end
  end

  // Status reads in the cycle after the case, answered one cycle later. No
  // write, run or park in that cycle, so the state holds across the read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_go_r       <= '0;
      halt_go_step_r  <= '0;
      halt_go_both_r  <= '0;
      halt_stop_r     <= '0;
      read_ready_r    <= '0;
      read_step_r     <= '0;
      read_both_r     <= '0;
      read_halted_r   <= '0;
      halting_none_r  <= '0;
      halting_step_r  <= '0;
      halting_start_r <= '0;
      run_halt_r      <= '0;
      run_resume_r    <= '0;
      ignored_r       <= '0;
      withdrawn_r     <= '0;
    end else begin
      run_halt_r      <= run_halt;
      run_resume_r    <= run_resume;
      ignored_r       <= ignored;
      withdrawn_r     <= withdrawn;
      halt_go_r       <= halt_go;
      halt_go_step_r  <= halt_go_step;
      halt_go_both_r  <= halt_go_both;
      halt_stop_r     <= halt_stop;
      halting_none_r  <= halting_none;
      halting_step_r  <= halting_step;
      halting_start_r <= halting_start;
      for (int c = 0; c < NC; c++) begin
        read_ready_r[c]  <= halt_go_r[c] && read_status[c] && !write_ctrl[c] && !sched.park[c] &&
                            !(i_run_valid && i_run_ctx == 1'(c));
        read_step_r[c]   <= halt_go_step_r[c];
        read_both_r[c]   <= halt_go_both_r[c];
        read_halted_r[c] <= halt_stop_r[c] && read_status[c] && !write_ctrl[c] && !sched.park[c];
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == init_done_r);

    // leaves concern the running context, and nothing is sent for a parked one
    if (i_leave_valid) begin
      assume (active_r && i_leave_ctx == active_ctx_r);
      assume (!sched.park[CTX_W'(i_leave_ctx)]);
      assume (i_leave_kind <= 3'(LV_HALT));
    end
    if (i_bp_hit) assume (i_leave_valid && i_leave_kind == 3'(LV_HALT));

    // a run names a READY context, while none runs or in the cycle of a leave
    if (i_run_valid) begin
      assume (sched.ready[CTX_W'(i_run_ctx)] && !sched.park[CTX_W'(i_run_ctx)]);
      assume (!active_r || (i_leave_valid && i_run_ctx != i_leave_ctx));
    end

    // every unit acknowledges a kill within ACK_MAX cycles and holds it
    if (kill.valid && kill_len_r >= 7'(ACK_MAX)) assume (&i_kill_ack);
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  for (genvar c = 0; c < NC; c++) begin : g_ctx
    always_comb begin
      if (i_rst_n) begin
        // HALT with RESUME or STEP in the cycle of the leave ends READY
        if (halt_go_r[c]) begin
          p_leave_halt_go :
          assert (sched.park[c] || (sched.ready[c] && !sched.halt_req[c] &&
                                    (halt_go_both_r[c] || sched.step[c] == halt_go_step_r[c])));
          p_resume_then_step : assert (!halt_go_both_r[c] || sched.park[c] || !sched.step[c]);
        end
        if (read_ready_r[c]) begin
          p_leave_halt_go_status :
          assert (reg_rsp.rvalid && reg_rsp.rdata[2:0] == 3'(CS_READY) && !reg_rsp.rdata[4] &&
                  (read_both_r[c] || reg_rsp.rdata[5] == read_step_r[c]));
        end

        // HALT alone in the cycle of the leave ends HALTED
        if (halt_stop_r[c]) begin
          p_leave_halt_stop : assert (!sched.ready[c] && !sched.step[c]);
        end
        if (read_halted_r[c]) begin
          p_leave_halt_stop_status :
          assert (reg_rsp.rvalid && reg_rsp.rdata[2:0] == 3'(CS_HALTED) && !reg_rsp.rdata[5]);
        end

        // pending halt set and withdrawn on a RUNNING context
        if (run_halt_r[c]) begin
          p_run_halt : assert (sched.park[c] || (sched.halt_req[c] && !sched.ready[c]));
        end
        if (run_resume_r[c]) begin
          p_run_resume : assert (sched.park[c] || (!sched.halt_req[c] && !sched.ready[c]));
        end

        // exceptions at halting leaves
        if (ignored_r[c]) begin
          p_leave_ignored : assert (!sched.ready[c]);
        end
        if (withdrawn_r[c]) begin
          p_leave_withdrawn : assert (sched.park[c] || (sched.ready[c] && !sched.halt_req[c]));
        end

        // a write in the cycle of a halting leave has no effect
        if (halting_none_r[c]) begin
          p_halting_none : assert (!sched.ready[c]);
        end
        if (halting_step_r[c]) begin
          p_halting_step : assert (!sched.ready[c] && !sched.step[c]);
        end
        if (halting_start_r[c]) begin
          p_halting_start : assert (!sched.ready[c] && !sched.restart[c]);
        end
      end

      // every case is reached, so no property holds for want of one
      c_halt_go_step : cover (halt_go[c] && halt_go_step[c]);
      c_halt_go_resume : cover (halt_go[c] && !halt_go_step[c] && !halt_go_both[c]);
      c_halt_go_status : cover (read_ready_r[c]);
      c_halt_stop_status : cover (read_halted_r[c]);
      c_run_halt : cover (run_halt[c]);
      c_run_resume : cover (run_resume[c]);
      c_halting_none : cover (halting_none[c] && i_reg_ctrl[CTRL_HALT] && i_reg_ctrl[CTRL_STEP]);
      c_halting_step : cover (halting_step[c]);
      c_halting_start : cover (halting_start[c]);
      c_ignored : cover (ignored[c]);
      c_withdrawn : cover (withdrawn[c]);
    end
  end
`endif

  // ===========================================================================
  // Concurrent repeats for simulation
  // ===========================================================================

`ifndef FORMAL
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // environment, checked on the testbench
  m_leave_running :
  assume property (i_leave_valid |-> active_r && i_leave_ctx == active_ctx_r && !sched.park[CTX_W'(i_leave_ctx)]);
  m_bp_halt :
  assume property (i_bp_hit |-> i_leave_valid && i_leave_kind == 3'(LV_HALT));
  m_run_ready :
  assume property (i_run_valid |-> sched.ready[CTX_W'(i_run_ctx)] && !sched.park[CTX_W'(i_run_ctx)] &&
                   (!active_r || (i_leave_valid && i_run_ctx != i_leave_ctx)));
  m_kill_ack :
  assume property (kill.valid && kill_len_r >= 7'(ACK_MAX) |-> &i_kill_ack);

  // the STEP after RESUME is checked only with +order, and the commands at
  // a halting leave only with +halting
  logic check_order;
  logic check_halting;

  initial begin
    check_order   = $test$plusargs("order");
    check_halting = $test$plusargs("halting");
  end

  for (genvar c = 0; c < NC; c++) begin : g_ctx
    s_leave_halt_go :
    assert property (halt_go[c] |=>
                     sched.park[c] || (sched.ready[c] && !sched.halt_req[c] &&
                                       ($past(halt_go_both[c]) || sched.step[c] == $past(halt_go_step[c]))));
    s_leave_halt_go_status :
    assert property (halt_go[c] ##1
                     read_status[c] && !write_ctrl[c] && !sched.park[c] && !(i_run_valid && i_run_ctx == 1'(c)) |=>
                     reg_rsp.rvalid && reg_rsp.rdata[2:0] == 3'(CS_READY) && !reg_rsp.rdata[4] &&
                     ($past(halt_go_both[c], 2) || reg_rsp.rdata[5] == $past(halt_go_step[c], 2)));
    s_resume_then_step :
    assert property (check_order && halt_go[c] && halt_go_both[c] |=> sched.park[c] || !sched.step[c]);
    s_run_halt : assert property (run_halt[c] |=> sched.park[c] || (sched.halt_req[c] && !sched.ready[c]));
    s_run_resume : assert property (run_resume[c] |=> sched.park[c] || (!sched.halt_req[c] && !sched.ready[c]));
    s_leave_ignored : assert property (ignored[c] |=> !sched.ready[c]);
    s_leave_withdrawn : assert property (withdrawn[c] |=> sched.park[c] || (sched.ready[c] && !sched.halt_req[c]));
    s_halting_none : assert property (check_halting && halting_none[c] |=> !sched.ready[c]);
    s_halting_step :
    assert property (check_halting && halting_step[c] |=> !sched.ready[c] && !sched.step[c]);
    s_halting_start :
    assert property (check_halting && halting_start[c] |=> !sched.ready[c] && !sched.restart[c]);
    s_leave_halt_stop :
    assert property (halt_stop[c] |=> !sched.ready[c] && !sched.step[c]);
    s_leave_halt_stop_status :
    assert property (halt_stop[c] ##1
                     read_status[c] && !write_ctrl[c] && !sched.park[c] |=>
                     reg_rsp.rvalid && reg_rsp.rdata[2:0] == 3'(CS_HALTED) && !reg_rsp.rdata[5]);
  end
`endif

endmodule
