// =============================================================================
// tb_fv_sched.sv : random controller and aborts for the pick properties
// =============================================================================

module tb_fv_sched;
  import ak_pkg::*;
  import ak_sched_pkg::*;

  localparam int unsigned ACK_MAX = 20;
  localparam int unsigned WATCHDOG = 40000;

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
  logic                    run_valid;
  logic                    run_ctx;
  logic                    post_valid;
  logic                    post_ctx;
  logic                    rearm_valid;
  logic                    rearm_group;
  logic [      TIME_W-1:0] rearm_rel;
  logic                    reg_valid;
  logic [             2:0] reg_sel;
  logic                    reg_index;
  logic [        XLEN-1:0] reg_wdata;
  logic                    abort_valid;
  logic                    abort_group;
  logic [     EPOCH_W-1:0] abort_epoch;
  logic [             2:0] abort_cause;
  logic                    dma_valid;
  logic                    dma_group;
  logic [     EPOCH_W-1:0] dma_epoch;
  logic                    detect_valid;
  logic                    detect_group;
  logic [NUM_KILL_ACK-1:0] kill_ack;

  ak_fv_sched #(
      .ACK_MAX(ACK_MAX)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_leave_valid (leave_valid),
      .i_leave_kind  (leave_kind),
      .i_leave_ctx   (leave_ctx),
      .i_leave_mask  (leave_mask),
      .i_run_valid   (run_valid),
      .i_run_ctx     (run_ctx),
      .i_post_valid  (post_valid),
      .i_post_ctx    (post_ctx),
      .i_rearm_valid (rearm_valid),
      .i_rearm_group (rearm_group),
      .i_rearm_rel   (rearm_rel),
      .i_reg_valid   (reg_valid),
      .i_reg_sel     (reg_sel),
      .i_reg_index   (reg_index),
      .i_reg_wdata   (reg_wdata),
      .i_abort_valid (abort_valid),
      .i_abort_group (abort_group),
      .i_abort_epoch (abort_epoch),
      .i_abort_cause (abort_cause),
      .i_dma_valid   (dma_valid),
      .i_dma_group   (dma_group),
      .i_dma_epoch   (dma_epoch),
      .i_detect_valid(detect_valid),
      .i_detect_group(detect_group),
      .i_kill_ack    (kill_ack)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned rounds;
  int unsigned cycles;
  int unsigned runs;
  int unsigned yields;
  int unsigned aborts;
  int unsigned ack_delay  [NUM_KILL_ACK];
  logic        group_idle;

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic idle_inputs();
    leave_valid  = 1'b0;
    leave_kind   = 3'(LV_YIELD);
    leave_ctx    = 1'b0;
    leave_mask   = '0;
    run_valid    = 1'b0;
    run_ctx      = 1'b0;
    post_valid   = 1'b0;
    post_ctx     = 1'b0;
    rearm_valid  = 1'b0;
    rearm_group  = 1'b0;
    rearm_rel    = '0;
    reg_valid    = 1'b0;
    reg_sel      = '0;
    reg_index    = 1'b0;
    reg_wdata    = '0;
    abort_valid  = 1'b0;
    abort_group  = 1'b0;
    abort_epoch  = '0;
    abort_cause  = '0;
    dma_valid    = 1'b0;
    dma_group    = 1'b0;
    dma_epoch    = '0;
    detect_valid = 1'b0;
    detect_group = 1'b0;
  endtask

  // Controller: run the first pick when nothing runs, leave after a while
  task automatic drive_controller();
    logic running;
    logic [CTX_W-1:0] running_ctx;
    running     = 1'b0;
    running_ctx = '0;
    for (int c = 0; c < 2; c++) begin
      if (dut.u_sched.u_ctx.state_v[c] == CS_RUNNING) begin
        running     = 1'b1;
        running_ctx = CTX_W'(c);
      end
    end
    if (running) begin
      if (chance(20)) begin
        leave_valid = 1'b1;
        leave_ctx   = running_ctx[0];
        leave_kind  = chance(70) ? 3'(LV_YIELD) : (chance(50) ? 3'(LV_WAIT) : 3'(LV_RETRY));
        leave_mask  = 2'($urandom);
        if (leave_kind == 3'(LV_YIELD)) yields++;
      end
    end else if (dut.sched.pick1_valid && dut.sched.pick1_ctx < 2 && dut.sched.ready[dut.sched.pick1_ctx] &&
                 chance(
            80
        )) begin
      run_valid = 1'b1;
      run_ctx   = dut.sched.pick1_ctx[0];
      runs++;
    end else if (dut.sched.ready[0] && chance(5)) begin
      // a stale pick is refused by the controller, which then runs another
      run_valid = 1'b1;
      run_ctx   = 1'b0;
      runs++;
    end
    if (chance(10)) begin
      post_valid = 1'b1;
      post_ctx   = 1'($urandom);
    end
  endtask

  // Software: start contexts, move them between groups, set the group table
  task automatic drive_software();
    if (chance(8)) begin
      reg_valid = 1'b1;
      reg_index = 1'($urandom);
      reg_sel   = 3'($urandom % 6);
      case (reg_sel)
        3'd0:    reg_wdata = chance(80) ? 32'h1 : (chance(50) ? 32'h2 : 32'h4);
        3'd1:    reg_wdata = 32'($urandom % 2);
        3'd2:    reg_wdata = {25'd0, 3'($urandom), 1'b0, 3'($urandom)};
        3'd3:    reg_wdata = 32'(200 + $urandom % 600);
        3'd5:    reg_wdata = 32'(1) << EV_SW;
        default: reg_wdata = chance(80) ? 32'h1 : (chance(50) ? 32'h2 : 32'h4);
      endcase
      // with +group_idle a context changes group only while IDLE or HALTED
      if (group_idle && reg_sel == 3'd1 && !(dut.u_sched.u_ctx.state_v[reg_index] inside {CS_IDLE, CS_HALTED}))
        reg_valid = 1'b0;
    end
    if (chance(2)) begin
      rearm_valid = 1'b1;
      rearm_group = 1'($urandom);
      rearm_rel   = chance(90) ? 32'(100 + $urandom % 900) : 32'($urandom);
    end
    if (chance(2)) begin
      detect_valid = 1'b1;
      detect_group = 1'($urandom);
    end
  endtask

  task automatic drive_aborts();
    if (chance(1)) begin
      abort_valid = 1'b1;
      abort_group = 1'($urandom);
      abort_cause = chance(50) ? 3'(AC_SW) : 3'(AC_FAULT);
      abort_epoch = chance(80) ? dut.u_sched.grp_epoch[abort_group] : EPOCH_W'($urandom);
    end
    if ($urandom % 200 == 0) begin
      dma_valid = 1'b1;
      dma_group = 1'($urandom);
      dma_epoch = chance(80) ? dut.u_sched.grp_epoch[dma_group] : EPOCH_W'($urandom);
    end
  endtask

  // Kill acknowledges rise 1 to ACK_MAX cycles into the kill and stay
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_KILL_ACK; k++) begin
      if (!rst_n || !dut.kill.valid) begin
        kill_ack[k]  <= 1'b0;
        ack_delay[k] <= 1 + ($urandom % (ACK_MAX - 1));
      end else if (ack_delay[k] != 0) begin
        ack_delay[k] <= ack_delay[k] - 1;
      end else begin
        kill_ack[k] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dut.u_sched.abort_restart.valid) aborts++;
  end

  initial begin
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20000;
    group_idle = $test$plusargs("group_idle");
    runs       = 0;
    yields     = 0;
    aborts     = 0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycles = 0; cycles < rounds; cycles++) begin
      @(negedge clk);
      idle_inputs();
      drive_controller();
      drive_software();
      drive_aborts();
    end
    $display("tb_fv_sched: %0d cycles, %0d runs, %0d yields, %0d aborts", rounds, runs, yields,
             aborts);
    $finish;
  end

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================

  int unsigned watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG + rounds) begin
      $error("tb_fv_sched: watchdog expired after %0d cycles", watchdog);
      $finish;
    end
  end

endmodule
