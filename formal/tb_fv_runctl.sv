// =============================================================================
// tb_fv_runctl.sv : run control around leaves, runs and aborts
// =============================================================================

module tb_fv_runctl;
  import ak_pkg::*;
  import ak_sched_pkg::*;

  localparam int unsigned ACK_MAX = 20;
  localparam int unsigned WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ===========================================================================
  // Harness inputs
  // ===========================================================================

  logic                    leave_valid;
  logic [             2:0] leave_kind;
  logic                    leave_ctx;
  logic [             1:0] leave_mask;
  logic                    bp_hit;
  logic                    run_valid;
  logic                    run_ctx;
  logic                    post_valid;
  logic                    post_ctx;
  logic                    reg_valid;
  logic                    reg_read;
  logic                    reg_index;
  logic [             3:0] reg_ctrl;
  logic                    abort_valid;
  logic                    abort_group;
  logic [NUM_KILL_ACK-1:0] kill_ack;

  ak_fv_runctl #(
      .ACK_MAX(ACK_MAX)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_leave_valid(leave_valid),
      .i_leave_kind (leave_kind),
      .i_leave_ctx  (leave_ctx),
      .i_leave_mask (leave_mask),
      .i_bp_hit     (bp_hit),
      .i_run_valid  (run_valid),
      .i_run_ctx    (run_ctx),
      .i_post_valid (post_valid),
      .i_post_ctx   (post_ctx),
      .i_reg_valid  (reg_valid),
      .i_reg_read   (reg_read),
      .i_reg_index  (reg_index),
      .i_reg_ctrl   (reg_ctrl),
      .i_abort_valid(abort_valid),
      .i_abort_group(abort_group),
      .i_kill_ack   (kill_ack)
  );

  // ===========================================================================
  // Common
  // ===========================================================================

  int unsigned rounds;
  int unsigned cycles;
  int unsigned cases;
  int unsigned checked;
  int unsigned unchecked;
  int unsigned errors;
  int unsigned go_cases;
  int unsigned compared;
  int unsigned stop_cases;
  int unsigned ack_delay [NUM_KILL_ACK];
  logic        ack_now;

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic idle_inputs();
    leave_valid = 1'b0;
    leave_kind  = 3'(LV_YIELD);
    leave_ctx   = 1'b0;
    leave_mask  = '0;
    bp_hit      = 1'b0;
    run_valid   = 1'b0;
    run_ctx     = 1'b0;
    post_valid  = 1'b0;
    post_ctx    = 1'b0;
    reg_valid   = 1'b0;
    reg_read    = 1'b0;
    reg_index   = 1'b0;
    reg_ctrl    = '0;
    abort_valid = 1'b0;
    abort_group = 1'b0;
  endtask

  // Kill acknowledges rise 1 to ACK_MAX cycles into the kill, or with the
  // kill when ack_now is set
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_KILL_ACK; k++) begin
      if (!rst_n || !dut.kill.valid) begin
        kill_ack[k]  <= 1'b0;
        ack_delay[k] <= 1 + ($urandom % (ACK_MAX - 1));
      end else if (ack_now || ack_delay[k] == 0) begin
        kill_ack[k] <= 1'b1;
      end else begin
        ack_delay[k] <= ack_delay[k] - 1;
      end
    end
  end

  int unsigned debug_seen;

  always @(posedge clk) begin
    if (rst_n && dut.sched.restart[0]) restarts_seen++;
    if (rst_n && dut.irq_set[IRQ_DEBUG]) debug_seen++;
  end

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  // The controller runs a READY context when none runs and leaves it at
  // random. CTX_CTRL writes fall mostly on the running context, and often
  // in the cycle of its leave.
  task automatic drive_random();
    logic active;
    logic ctx;
    logic other;
    active = dut.active_r;
    ctx    = dut.active_ctx_r;

    if (active && dut.sched.park[CTX_W'(ctx)]) begin
      // the controller drops a parked context and sends nothing this cycle
    end else if (active && chance(30)) begin
      leave_valid = 1'b1;
      leave_ctx   = ctx;
      leave_kind  = 3'($urandom % 6);
      leave_mask  = 2'($urandom);
      bp_hit      = leave_kind == 3'(LV_HALT) && chance(30);
      other       = !ctx;
      if (dut.sched.ready[CTX_W'(other)] && !dut.sched.park[CTX_W'(other)] && chance(50)) begin
        run_valid = 1'b1;
        run_ctx   = other;
      end
    end else if (!active) begin
      other = 1'($urandom);
      if (dut.sched.ready[CTX_W'(other)] && !dut.sched.park[CTX_W'(other)] && chance(60)) begin
        run_valid = 1'b1;
        run_ctx   = other;
      end
    end

    if (chance(40)) begin
      reg_valid = 1'b1;
      reg_read  = chance(40);
      reg_index = (active && chance(70)) ? ctx : 1'($urandom);
      reg_ctrl  = chance(50) ? 4'(4'b0010 | ($urandom % 16)) : 4'($urandom % 16);
    end
    if (chance(10)) begin
      post_valid = 1'b1;
      post_ctx   = 1'($urandom);
    end
    if (chance(1)) begin
      abort_valid = 1'b1;
      abort_group = 1'($urandom);
    end
  endtask

  // ===========================================================================
  // Directed cases against a reference of the context rules
  // ===========================================================================

  // Context 0 alone, state as the specification gives it. "sure" drops where
  // the specification leaves the outcome open, and "bits_sure" where it does
  // not say when HALT_PENDING or STEP clears; such cases are run and
  // counted, not checked. With +halting a write in the cycle of a leave that
  // halts the context has no effect (apart from the withdrawal by RESUME),
  // and with +order a STEP after RESUME is ignored.
  typedef struct {
    ctx_state_e  state;
    logic        pend;
    logic        step;
    logic        on_units;
    logic        sure;
    logic        bits_sure;
    int unsigned restarts;
  } ref_t;

  ref_t        ref_ctx;
  logic        check_order;
  logic        check_halting;
  logic        abort_case;
  int unsigned restarts_seen;

  function automatic ref_t ref_cycle(input ref_t r, input logic leave, input logic [2:0] kind,
                                     input logic bp, input logic run, input logic write,
                                     input logic [3:0] ctrl);
    logic ignore_go;
    logic ignore_all;
    logic withdrawn;
    ignore_go  = 1'b0;
    ignore_all = 1'b0;
    withdrawn  = 1'b0;

    // records first
    if (run && r.state == CS_READY) r.state = CS_RUNNING;
    if (leave && r.state == CS_RUNNING) begin
      r.on_units = 1'b0;
      if (kind == 3'(LV_FAULT)) begin
        // what a fault leave does to a pending halt or step is not stated
        if (r.pend || r.step) r.bits_sure = 1'b0;
        r.state = CS_WAITING;
      end else if (r.step || bp || (kind == 3'(LV_HALT) && !r.pend)) begin
        // halted for a step, a breakpoint or an ebreak
        if (r.step) r.bits_sure = 1'b0;
        r.state    = CS_HALTED;
        r.pend     = 1'b0;
        ignore_go  = 1'b1;
        ignore_all = check_halting;
      end else if (r.pend && write && ctrl[CTRL_RESUME]) begin
        // the RESUME withdraws the request before the leave. Whether a
        // HALT beside it then halts the context is not stated.
        if (ctrl[CTRL_HALT]) r.sure = 1'b0;
        r.pend     = 1'b0;
        withdrawn  = 1'b1;
        r.state    = kind inside {3'(LV_YIELD), 3'(LV_HALT)} ? CS_READY : CS_WAITING;
        r.on_units = kind == 3'(LV_VWAIT);
      end else if (r.pend) begin
        if (write && ctrl[CTRL_STEP] && !check_halting) r.sure = 1'b0;
        r.state    = CS_HALTED;
        r.pend     = 1'b0;
        ignore_all = check_halting;
      end else begin
        r.state    = kind inside {3'(LV_YIELD)} ? CS_READY : CS_WAITING;
        r.on_units = kind == 3'(LV_VWAIT);
      end
    end

    // then the commands in bit order
    if (write && ctrl[CTRL_START] && leave && r.state == CS_HALTED && !check_halting) r.sure = 1'b0;
    if (write && !ignore_all) begin
      if (ctrl[CTRL_START] && r.state inside {CS_IDLE, CS_HALTED}) begin
        if (r.step) r.bits_sure = 1'b0;
        r.state = CS_READY;
        r.restarts++;
      end
      if (ctrl[CTRL_HALT]) begin
        if (r.state inside {CS_READY, CS_WAITING}) r.state = CS_HALTED;
        else if (r.state == CS_RUNNING) r.pend = 1'b1;
      end
      if (ctrl[CTRL_RESUME] && !ignore_go && !withdrawn) begin
        if (r.state == CS_HALTED) begin
          r.state = CS_READY;
          // STEP then finds READY and is ignored, checked only with +order
          if (ctrl[CTRL_STEP] && !check_order) r.bits_sure = 1'b0;
        end else if (r.state == CS_RUNNING) begin
          r.pend = 1'b0;
        end
      end
      if (ctrl[CTRL_STEP] && !ignore_go && r.state == CS_HALTED) begin
        r.state = CS_READY;
        r.step  = 1'b1;
      end
    end
    return r;
  endfunction

  // A vwait on no unit wakes one cycle after its leave, after the commands
  // of that cycle
  function automatic ref_t ref_wake(input ref_t r);
    if (r.state == CS_WAITING && r.on_units) begin
      r.state    = CS_READY;
      r.on_units = 1'b0;
    end
    return r;
  endfunction

  string case_name;
  logic  case_fail;

  task automatic check_ready();
    if (ref_ctx.sure && !dut.sched.park[0] && dut.sched.ready[0] != (ref_ctx.state == CS_READY)) begin
      if (!case_fail)
        $error("tb_fv_runctl: %s: cycle %0d: ready %0b, expected state %s", case_name, cycles,
               dut.sched.ready[0], ref_ctx.state.name());
      case_fail = 1'b1;
    end
  endtask

  // One cycle of context 0: drive, check the outputs against the reference,
  // then advance the reference. Inputs are driven on the falling edge.
  task automatic cycle0(input logic leave, input logic [2:0] kind, input logic bp, input logic run,
                        input logic write, input logic [3:0] ctrl);
    logic waking;
    @(negedge clk);
    idle_inputs();
    cycles++;
    leave_valid = leave;
    leave_kind  = kind;
    bp_hit      = bp;
    run_valid   = run;
    if (write) begin
      reg_valid = 1'b1;
      reg_ctrl  = ctrl;
    end
    #1;
    check_ready();
    waking  = ref_ctx.state == CS_WAITING && ref_ctx.on_units;
    ref_ctx = ref_cycle(ref_ctx, leave, kind, bp, run, write, ctrl);
    if (waking) ref_ctx = ref_wake(ref_ctx);
  endtask

  task automatic idle0(input int unsigned count);
    repeat (count) cycle0(1'b0, '0, 1'b0, 1'b0, 1'b0, '0);
  endtask

  task automatic write0(input logic [3:0] ctrl);
    cycle0(1'b0, '0, 1'b0, 1'b0, 1'b1, ctrl);
  endtask

  task automatic reset_case(input string name);
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n                 = 1'b1;
    case_name             = name;
    case_fail             = 1'b0;
    ref_ctx               = '{CS_IDLE, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 0};
    restarts_seen         = 0;
    debug_seen            = 0;
    abort_case            = 1'b0;
    cases++;
  endtask

  // Status read of context 0, answered in the next cycle
  logic [7:0] last_status;

  task automatic read_check();
    logic [XLEN-1:0] status;
    logic            answered;
    @(negedge clk);
    idle_inputs();
    reg_valid = 1'b1;
    reg_read  = 1'b1;
    #1;
    check_ready();
    @(negedge clk);
    idle_inputs();
    #1;
    status   = dut.reg_rsp.rdata;
    answered = dut.reg_rsp.rvalid;

    // two more cycles, so that a DEBUG pulse of the last write is counted
    idle0(2);
    last_status = status[7:0];
    if (!ref_ctx.sure) begin
      unchecked++;
      if ($test$plusargs("show_open"))
        $display("tb_fv_runctl: open %s: state %0d pend %0b step %0b", case_name, status[2:0], status[4],
                 status[5]);
      return;
    end
    checked++;
    if (!answered || status[2:0] != 3'(ref_ctx.state) ||
        (ref_ctx.bits_sure && (status[4] != ref_ctx.pend || status[5] != ref_ctx.step))) begin
      $error("tb_fv_runctl: %s: CTX_STATUS 0x%02h, expected state %s pend %0b step %0b", case_name,
             status[7:0], ref_ctx.state.name(), ref_ctx.pend, ref_ctx.step);
      case_fail = 1'b1;
    end
    if (!abort_case && restarts_seen != ref_ctx.restarts) begin
      $error("tb_fv_runctl: %s: %0d START restarts, expected %0d", case_name, restarts_seen,
             ref_ctx.restarts);
      case_fail = 1'b1;
    end
    if (case_fail) errors++;
  endtask

  // Start context 0 and run it, halt pending or stepping as asked
  localparam int unsigned PRE_CLEAN = 0;
  localparam int unsigned PRE_PEND = 1;
  localparam int unsigned PRE_STEP = 2;

  task automatic start_running(input int unsigned pre);
    write0(4'b0001);
    if (pre == PRE_STEP) begin
      write0(4'b0010);
      write0(4'b1000);
    end
    cycle0(1'b0, '0, 1'b0, 1'b1, 1'b0, '0);
    if (pre == PRE_PEND) write0(4'b0010);
    else idle0(1);
  endtask

  // Writes of every CTX_CTRL value in the cycle before, of and after a leave
  // of each kind, from a clean, a halt-pending and a stepping context
  // Outcome of each leave case: CTX_STATUS, DEBUG pulses and START restarts
  logic [7:0]  leave_status  [3][7][3][16];
  int unsigned leave_debug   [3][7][3][16];
  int unsigned leave_restarts[3][7][3][16];

  task automatic directed_leaves();
    string kinds[7] = '{"yield", "wait", "vwait", "retry", "fault", "halt", "breakpoint"};
    for (int pre = 0; pre < 3; pre++) begin
      for (int k = 0; k < 7; k++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          for (int ctrl = 0; ctrl < 16; ctrl++) begin
            logic [2:0] kind;
            logic       bp;
            kind = k == 6 ? 3'(LV_HALT) : 3'(k);
            bp   = k == 6;
            reset_case($sformatf("leave %s pre %0d offset %0d ctrl 0x%h", kinds[k], pre, offset, ctrl));
            start_running(pre);
            cycle0(1'b0, '0, 1'b0, 1'b0, offset == -1, 4'(ctrl));
            cycle0(1'b1, kind, bp, 1'b0, offset == 0, 4'(ctrl));
            cycle0(1'b0, '0, 1'b0, 1'b0, offset == 1, 4'(ctrl));
            idle0(2);
            read_check();
            leave_status[pre][k][offset+1][ctrl]   = last_status;
            leave_debug[pre][k][offset+1][ctrl]    = debug_seen;
            leave_restarts[pre][k][offset+1][ctrl] = restarts_seen;
          end
        end
      end
    end
  endtask

  // A write in the cycle of a leave acts on the state that the leave gives,
  // so it ends as the same write one cycle later, DEBUG pulses and restarts
  // included. The exceptions of the specification are skipped.
  task automatic compare_leave_cycles();
    string kinds[7] = '{"yield", "wait", "vwait", "retry", "fault", "halt", "breakpoint"};
    for (int pre = 0; pre < 3; pre++) begin
      for (int k = 0; k < 7; k++) begin
        for (int ctrl = 0; ctrl < 16; ctrl++) begin
          logic halting;
          halting = k >= 4 || pre != 0;
          if (k == 4 && pre != 0) continue;
          if (halting && (ctrl[CTRL_RESUME] || ctrl[CTRL_STEP] || ctrl[CTRL_START])) continue;
          compared++;
          if ($test$plusargs("show_pairs"))
            $display("tb_fv_runctl: pair leave %s pre %0d ctrl 0x%h: 0x%02h %0d DEBUG %0d restarts", kinds[k], pre,
                     ctrl, leave_status[pre][k][1][ctrl], leave_debug[pre][k][1][ctrl], leave_restarts[pre][k][1][ctrl]);
          if (leave_status[pre][k][1][ctrl] != leave_status[pre][k][2][ctrl] ||
              leave_debug[pre][k][1][ctrl] != leave_debug[pre][k][2][ctrl] ||
              leave_restarts[pre][k][1][ctrl] != leave_restarts[pre][k][2][ctrl]) begin
            $error("tb_fv_runctl: leave %s pre %0d ctrl 0x%h: in the leave cycle CTX_STATUS 0x%02h, %0d DEBUG, %0d restarts; one cycle later 0x%02h, %0d DEBUG, %0d restarts",
                   kinds[k], pre, ctrl, leave_status[pre][k][1][ctrl], leave_debug[pre][k][1][ctrl],
                   leave_restarts[pre][k][1][ctrl], leave_status[pre][k][2][ctrl],
                   leave_debug[pre][k][2][ctrl], leave_restarts[pre][k][2][ctrl]);
            errors++;
          end
        end
      end
    end
  endtask

  // Writes in the cycle before, of and after the controller starts the
  // context. The controller runs it only while it is READY.
  task automatic directed_runs();
    for (int offset = -1; offset <= 1; offset++) begin
      for (int ctrl = 0; ctrl < 16; ctrl++) begin
        reset_case($sformatf("run offset %0d ctrl 0x%h", offset, ctrl));
        write0(4'b0001);
        cycle0(1'b0, '0, 1'b0, 1'b0, offset == -1, 4'(ctrl));
        cycle0(1'b0, '0, 1'b0, ref_ctx.state == CS_READY, offset == 0, 4'(ctrl));
        cycle0(1'b0, '0, 1'b0, 1'b0, offset == 1, 4'(ctrl));
        idle0(2);
        read_check();
      end
    end
  endtask

  // Writes in each cycle of an abort of the context's group, from RUNNING,
  // READY and HALTED, with prompt acknowledges. A write before the restart
  // step is undone by it, one after the restart pulse acts on WAITING, and
  // one in the restart step is left open.
  task automatic directed_aborts();
    string states[3] = '{"running", "ready", "halted"};
    for (int s = 0; s < 3; s++) begin
      for (int offset = 0; offset < 12; offset++) begin
        for (int ctrl = 0; ctrl < 16; ctrl++) begin
          int unsigned pulse;
          reset_case($sformatf("abort %s offset %0d ctrl 0x%h", states[s], offset, ctrl));
          abort_case = 1'b1;
          write0(4'b0001);
          if (s == 0) cycle0(1'b0, '0, 1'b0, 1'b1, 1'b0, '0);
          if (s == 2) write0(4'b0010);
          idle0(1);

          pulse = 0;
          for (int t = 0; t < 16; t++) begin
            @(negedge clk);
            idle_inputs();
            cycles++;
            abort_valid = t == 0;
            abort_group = 1'b0;
            if (t == offset) begin
              reg_valid = 1'b1;
              reg_ctrl  = 4'(ctrl);
            end
            #1;
            if (dut.rearm_valid && pulse == 0) pulse = t;
          end
          if (pulse == 0) begin
            $error("tb_fv_runctl: %s: no restart", case_name);
            case_fail = 1'b1;
          end
          ref_ctx.state = CS_WAITING;
          ref_ctx.pend  = 1'b0;
          ref_ctx.step  = 1'b0;
          if (offset >= pulse) ref_ctx = ref_cycle(ref_ctx, 1'b0, '0, 1'b0, 1'b0, 1'b1, 4'(ctrl));
          else if (offset == pulse - 1 && ctrl != 0) ref_ctx.sure = 1'b0;
          idle0(1);
          read_check();
        end
      end
    end
  endtask

  // Every CTX_CTRL value to a HALTED context with no record in the cycle
  task automatic directed_halted();
    for (int ctrl = 0; ctrl < 16; ctrl++) begin
      reset_case($sformatf("halted ctrl 0x%h", ctrl));
      write0(4'b0001);
      write0(4'b0010);
      write0(4'(ctrl));
      idle0(2);
      read_check();
    end
  endtask

  initial begin
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20000;
    cycles    = 0;
    cases     = 0;
    checked   = 0;
    unchecked = 0;
    errors    = 0;
    go_cases  = 0;
    compared  = 0;
    stop_cases = 0;
    ack_now   = 1'b0;
    check_order = $test$plusargs("order");
    check_halting = $test$plusargs("halting");
    idle_inputs();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    if ($test$plusargs("directed")) begin
      ack_now = 1'b1;
      directed_leaves();
      compare_leave_cycles();
      directed_runs();
      directed_aborts();
      directed_halted();
      $display("tb_fv_runctl: %0d directed cases, %0d checked, %0d open, %0d pairs compared, %0d failed",
               cases, checked, unchecked, compared, errors);
      if (errors != 0) $error("tb_fv_runctl: %0d directed cases failed", errors);
    end else begin
      for (int i = 0; i < rounds; i++) begin
        @(negedge clk);
        idle_inputs();
        cycles++;
        drive_random();
        #1;
        go_cases += $countones(dut.halt_go);
        stop_cases += $countones(dut.halt_stop);
      end
      $display("tb_fv_runctl: %0d cycles of random traffic, %0d HALT with RESUME or STEP and %0d HALT alone at a leave",
               rounds, go_cases, stop_cases);
      if (go_cases == 0 || stop_cases == 0) $error("tb_fv_runctl: a leave case was never reached");
    end
    $finish;
  end

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================

  int unsigned watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG + rounds) begin
      $error("tb_fv_runctl: watchdog expired after %0d cycles", watchdog);
      $finish;
    end
  end

endmodule
