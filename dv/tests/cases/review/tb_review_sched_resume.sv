// =============================================================================
// tb_review_sched_resume.sv : RESUME taken in the cycle of a step or breakpoint
// =============================================================================

`timescale 1ns / 1ps

module tb_review_sched_resume;

  import ak_pkg::*;

  localparam int CTX = 3;
  localparam int GROUP = 5;

  logic                              clk;
  logic                              rst_n;
  int                                cycle;
  int                                errors;

  ctl2sched_t                        ctl;
  sched2ctl_t                        sched;
  fault_rec_t   [     NUM_CTX-1:0]   fault;
  ev_post_t     [  2*NUM_CHAN-1:0]   dfe_ev;
  ev_post_t     [    NUM_BANK-1:0]   mem_ev;
  logic         [    NUM_UNIT-1:0]   cpl_ready;
  logic                              fwd_valid;
  cpl_t                              fwd;
  kill_t                             kill;
  logic                              rearm_valid;
  logic         [   NUM_GROUP-1:0]   rearm_groups;
  bus_req_t                          reg_req;
  bus_rsp_t                          reg_rsp;
  logic         [     NUM_IRQ-1:0]   irq_set;
  logic         [      TIME_W-1:0]   now;
  logic                              quiet;
  abort_trace_t                      abort_trace;
  bit                                seen_debug;

  ak_sched u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctl         (ctl),
      .o_sched       (sched),
      .i_abort_ctl   ('0),
      .i_fault       (fault),
      .i_abort_dma   ('0),
      .i_dfe_ev      (dfe_ev),
      .i_mem_ev      (mem_ev),
      .i_cpl_valid   ('0),
      .i_cpl         ('0),
      .o_cpl_ready   (cpl_ready),
      .o_cpl_valid   (fwd_valid),
      .o_cpl         (fwd),
      .o_kill        (kill),
      .i_kill_ack    ('1),
      .o_rearm_valid (rearm_valid),
      .o_rearm_groups(rearm_groups),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .i_post_mask   ('0),
      .o_irq_set     (irq_set),
      .o_time        (now),
      .o_quiet       (quiet),
      .o_abort_trace (abort_trace)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (irq_set[IRQ_DEBUG]) seen_debug <= 1'b1;
  end

  // ===========================================================================
  // Drivers, inputs change at the falling edge
  // ===========================================================================

  function automatic logic [ADDR_W-1:0] ctx_reg(int n, int off);
    return REG_BASE + ADDR_W'(32'h100 + 32'h40 * n + off);
  endfunction

  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    ctl     = '0;
    reg_req = '0;
  endtask

  // Register write; ctl is held until the write has been answered
  task automatic reg_write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    reg_req.valid  = 1'b1;
    reg_req.write  = 1'b1;
    reg_req.addr   = addr;
    reg_req.wdata  = data;
    reg_req.strobe = 4'hF;
    do @(posedge clk); while (!reg_rsp.ready);
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.rvalid) begin
      @(posedge clk);
      @(negedge clk);
    end
    if (reg_rsp.err) begin
      $error("[%0d] write 0x%05h answered with an error", cycle, addr);
      errors++;
    end
    tick();
  endtask

  task automatic ctx_cmd(input logic [3:0] bits);
    reg_write(ctx_reg(CTX, 'h00), 32'(bits));
  endtask

  task automatic expect_state(input ctx_state_e state, input string what);
    if (u_dut.u_ctx.state_v[CTX] != state) begin
      $error("[%0d] %s: context %0d is %s, expected %s", cycle, what, CTX,
             u_dut.u_ctx.state_v[CTX].name(), state.name());
      errors++;
    end
  endtask

  task automatic run();
    ctl.run_valid = 1'b1;
    ctl.run_ctx   = CTX_W'(CTX);
    tick();
    expect_state(CS_RUNNING, "run");
  endtask

  // Leave for a halt with RESUME taken in the same cycle
  task automatic halt_leave_with_resume(input logic breakpoint);
    ctl.leave_valid = 1'b1;
    ctl.leave_ctx   = CTX_W'(CTX);
    ctl.leave_kind  = LV_HALT;
    ctl.bp_hit      = breakpoint;
    ctl.bp_ctx      = CTX_W'(CTX);
    ctx_cmd(4'b0100);
  endtask

  initial begin
    cycle      = 0;
    errors     = 0;
    seen_debug = 1'b0;
    rst_n      = 1'b0;
    ctl        = '0;
    reg_req    = '0;
    fault      = '0;
    dfe_ev     = '0;
    mem_ev     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();

    reg_write(ctx_reg(CTX, 'h10), 32'(GROUP));
    ctx_cmd(4'b0001);
    run();

    // Single step: a RUNNING context with step set and no halt pending
    ctx_cmd(4'b0010);
    ctl.leave_valid = 1'b1;
    ctl.leave_ctx   = CTX_W'(CTX);
    ctl.leave_kind  = LV_YIELD;
    tick();
    expect_state(CS_HALTED, "halt taken at a yield");
    ctx_cmd(4'b1000);
    expect_state(CS_READY, "step");
    run();
    if (sched.halt_req[CTX]) begin
      $error("[%0d] halt pending while stepping", cycle);
      errors++;
    end
    seen_debug = 1'b0;
    halt_leave_with_resume(1'b0);
    expect_state(CS_HALTED, "step leave in the cycle of RESUME (RESUME ignored, no halt pending)");
    // The scheduler applies a leave one cycle after it is sent, so its DEBUG
    // pulse comes a cycle later too
    tick();
    if (!seen_debug) begin
      $error("[%0d] no DEBUG interrupt for the step halt", cycle);
      errors++;
    end

    // Breakpoint: a RUNNING context with no halt pending
    ctx_cmd(4'b0100);
    expect_state(CS_READY, "resume after the step");
    run();
    seen_debug = 1'b0;
    halt_leave_with_resume(1'b1);
    expect_state(CS_HALTED, "breakpoint leave in the cycle of RESUME (RESUME ignored, no halt pending)");
    // The scheduler applies a leave one cycle after it is sent, so its DEBUG
    // pulse comes a cycle later too
    tick();
    if (!seen_debug) begin
      $error("[%0d] no DEBUG interrupt for the breakpoint", cycle);
      errors++;
    end

    if (errors == 0) $display("PASS: RESUME in the cycle of a step or breakpoint leave");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
