// =============================================================================
// tb_review_sched_worst.sv : longest abort release of a controller request
// =============================================================================

`timescale 1ns / 1ps

module tb_review_sched_worst;

  import ak_pkg::*;

  localparam int FIRST_GROUP = 1;
  localparam int LATE_GROUP = 2;
  localparam int RELEASE_LIMIT = 64;
  localparam int EXPECTED = 2 * KILL_ACK_MAX + 8;

  logic                              clk;
  logic                              rst_n;
  int                                cycle;
  int                                errors;

  ctl2sched_t                        ctl;
  sched2ctl_t                        sched;
  abort_req_t                        abort_ctl;
  abort_req_t                        abort_dma;
  fault_rec_t   [     NUM_CTX-1:0]   fault;
  ev_post_t     [  2*NUM_CHAN-1:0]   dfe_ev;
  ev_post_t     [    NUM_BANK-1:0]   mem_ev;
  logic         [    NUM_UNIT-1:0]   cpl_ready;
  logic                              fwd_valid;
  cpl_t                              fwd;
  kill_t                             kill;
  logic         [NUM_KILL_ACK-1:0]   kill_ack;
  logic                              rearm_valid;
  logic         [   NUM_GROUP-1:0]   rearm_groups;
  bus_req_t                          reg_req;
  bus_rsp_t                          reg_rsp;
  logic         [     NUM_IRQ-1:0]   irq_set;
  logic         [      TIME_W-1:0]   now;
  logic                              quiet;
  abort_trace_t                      abort_trace;

  int                                kill_age;
  int                                sent_at;
  int                                first_rearm;
  int                                late_rearm;

  ak_sched u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctl         (ctl),
      .o_sched       (sched),
      .i_abort_ctl   (abort_ctl),
      .i_fault       (fault),
      .i_abort_dma   (abort_dma),
      .i_dfe_ev      (dfe_ev),
      .i_mem_ev      (mem_ev),
      .i_cpl_valid   ('0),
      .i_cpl         ('0),
      .o_cpl_ready   (cpl_ready),
      .o_cpl_valid   (fwd_valid),
      .o_cpl         (fwd),
      .o_kill        (kill),
      .i_kill_ack    (kill_ack),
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

  // Every acknowledge comes at the bound, KILL_ACK_MAX cycles after the
  // first kill cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!kill.valid) kill_age <= 0;
    else kill_age <= kill_age + 1;
    if (rearm_valid && rearm_groups[FIRST_GROUP] && first_rearm < 0) first_rearm <= cycle;
    if (rearm_valid && rearm_groups[LATE_GROUP] && late_rearm < 0) late_rearm <= cycle;
  end

  assign kill_ack = (kill.valid && kill_age >= KILL_ACK_MAX) ? '1 : '0;

  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    abort_ctl = '0;
    abort_dma = '0;
  endtask

  initial begin
    cycle       = 0;
    errors      = 0;
    kill_age    = 0;
    first_rearm = -1;
    late_rearm  = -1;
    rst_n       = 1'b0;
    ctl         = '0;
    reg_req     = '0;
    fault       = '0;
    dfe_ev      = '0;
    mem_ev      = '0;
    abort_ctl   = '0;
    abort_dma   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();
    tick();

    // The DMA request is taken in this cycle and starts a sequence in the
    // next, which is the cycle in which the controller's request of the
    // same cycle is presented, so that one waits for the whole sequence
    abort_dma.valid = 1'b1;
    abort_dma.group = GROUP_W'(FIRST_GROUP);
    abort_dma.epoch = '0;
    abort_dma.cause = AC_DMA;
    abort_ctl.valid = 1'b1;
    abort_ctl.group = GROUP_W'(LATE_GROUP);
    abort_ctl.epoch = '0;
    abort_ctl.cause = AC_FAULT;
    sent_at         = cycle;
    tick();

    repeat (3 * RELEASE_LIMIT) tick();

    if (first_rearm < 0 || late_rearm < 0) begin
      $error("release missing: group %0d at %0d, group %0d at %0d", FIRST_GROUP, first_rearm,
             LATE_GROUP, late_rearm);
      errors++;
    end else begin
      $display("group %0d released %0d cycles after the request, group %0d after %0d",
               FIRST_GROUP, first_rearm - sent_at, LATE_GROUP, late_rearm - sent_at);
      if (late_rearm - sent_at > RELEASE_LIMIT) begin
        $error("release of the controller request took %0d cycles, limit %0d",
               late_rearm - sent_at, RELEASE_LIMIT);
        errors++;
      end
      if (late_rearm - sent_at != EXPECTED) begin
        $error("release of the controller request took %0d cycles, ak_sched.rst 6.4 gives %0d",
               late_rearm - sent_at, EXPECTED);
        errors++;
      end
    end

    if (errors == 0) $display("PASS: worst abort release of a controller request");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
