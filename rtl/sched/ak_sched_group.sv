// =============================================================================
// ak_sched_group.sv : task-group table, deadlines and watchdog
// =============================================================================

module ak_sched_group
  import ak_pkg::*;
  import ak_sched_pkg::*;
#(
    parameter int unsigned NUM_DET = 2 * NUM_CHAN
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_now,

    // Deadline arming and completion
    input group_op_t [NUM_DET-1:0] i_detect,
    input logic                    i_rearm_valid,
    input logic      [GROUP_W-1:0] i_rearm_group,
    input logic      [ TIME_W-1:0] i_rearm_rel,
    input group_op_t               i_done,

    // Abort sequencer steps
    input group_set_t                   i_abort_first,
    input group_set_t                   i_abort_restart,
    input abort_cause_e [NUM_GROUP-1:0] i_abort_cause,
    input logic         [NUM_GROUP-1:0] i_aborting,

    // Registers
    input  reg_acc_t   i_reg,
    output reg_ans_t   o_reg,
    output abort_req_t o_reg_abort,

    // Watchdog, every group that missed in one cycle
    output logic [NUM_GROUP-1:0] o_miss,

    // Table
    output logic [NUM_GROUP-1:0]              o_armed,
    output logic [NUM_GROUP-1:0][ TIME_W-1:0] o_abs,
    output logic [NUM_GROUP-1:0][EPOCH_W-1:0] o_epoch,
    output logic [NUM_GROUP-1:0][        2:0] o_class,
    output logic [NUM_GROUP-1:0][        2:0] o_prio
);

  localparam int unsigned CNT_W = 16;

  // ===========================================================================
  // State
  // ===========================================================================

  logic [NUM_GROUP-1:0][TIME_W-1:0] rel_r;
  logic [NUM_GROUP-1:0][TIME_W-1:0] abs_r, abs_nxt;
  logic [NUM_GROUP-1:0] armed_r, armed_nxt;
  logic         [NUM_GROUP-1:0][EPOCH_W-1:0] epoch_r;
  logic         [NUM_GROUP-1:0][        2:0] class_r;
  logic         [NUM_GROUP-1:0][        2:0] prio_r;
  logic         [NUM_GROUP-1:0][  CNT_W-1:0] misses_r;
  logic         [NUM_GROUP-1:0][  CNT_W-1:0] aborts_r;
  logic         [NUM_GROUP-1:0][   XLEN-1:0] min_slack_r;
  abort_cause_e [NUM_GROUP-1:0]              cause_r;
  logic         [NUM_GROUP-1:0]              expired_r;
  logic         [NUM_GROUP-1:0]              touch;
  logic         [NUM_GROUP-1:0][ TIME_W-1:0] late;

  // Detect pipeline: the arm time is the detect cycle
  group_op_t    [  NUM_DET-1:0]              det_r;
  logic         [   TIME_W-1:0]              det_time_r;

  // Controller records, applied in the cycle after they arrive
  logic                                      rearm_valid_r;
  logic         [  GROUP_W-1:0]              rearm_group_r;
  logic         [   TIME_W-1:0]              rearm_rel_r;
  group_op_t                                 done_r;
  logic                                      cmd_arm_r;
  logic                                      cmd_disarm_r;
  logic         [  GROUP_W-1:0]              cmd_group_r;

  // Done pipeline: slack, then the minimum
  logic                                      slack_valid_r;
  logic         [  GROUP_W-1:0]              slack_group_r;
  logic         [   TIME_W-1:0]              done_slack_r;

  // Relative deadlines picked for each arm source
  logic         [  NUM_DET-1:0][ TIME_W-1:0] det_rel_r;
  logic         [   TIME_W-1:0]              cmd_rel_r;

  // Misses and abort first cycle
  logic         [NUM_GROUP-1:0]              missed;
  logic         [NUM_GROUP-1:0]              first_set;

  // Register decode
  logic                                      reg_group_hit;
  logic         [  GROUP_W-1:0]              reg_group;
  logic         [          4:0]              reg_off;
  logic                                      wr_deadline;
  logic                                      wr_sched;
  logic                                      wr_cmd;

  assign reg_group_hit = i_reg.valid && (i_reg.addr[11:10] == 2'b01);
  assign reg_group     = i_reg.addr[9:5];
  assign reg_off       = i_reg.addr[4:0];
  assign wr_deadline   = reg_group_hit && i_reg.write && (reg_off == GRP_DEADLINE);
  assign wr_sched      = reg_group_hit && i_reg.write && (reg_off == GRP_SCHED);
  assign wr_cmd        = reg_group_hit && i_reg.write && (reg_off == GRP_CMD);

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  // A group whose abort starts in this cycle is disarmed by it and not counted
  assign first_set     = i_abort_first.valid ? i_abort_first.groups : '0;
  assign missed        = armed_r & expired_r & ~first_set;

  always_comb begin
    for (int g = 0; g < NUM_GROUP; g++) late[g] = i_now - abs_r[g];
  end

  // ===========================================================================
  // Armed and absolute deadline
  // ===========================================================================

  // One adder per arm source, shared by all groups
  logic [NUM_DET-1:0][TIME_W-1:0] det_abs;
  logic [ TIME_W-1:0]             rearm_abs;
  logic [ TIME_W-1:0]             cmd_abs;

  always_comb begin
    for (int d = 0; d < NUM_DET; d++) det_abs[d] = det_time_r + det_rel_r[d];
    rearm_abs = det_time_r + rearm_rel_r;
    cmd_abs   = det_time_r + cmd_rel_r;
  end

  always_comb begin
    armed_nxt = armed_r;
    abs_nxt   = abs_r;
    touch     = '0;
    for (int g = 0; g < NUM_GROUP; g++) begin
      // done and disarm
      if ((done_r.valid && done_r.group == GROUP_W'(g)) ||
          (cmd_disarm_r && cmd_group_r == GROUP_W'(g))) begin
        armed_nxt[g] = 1'b0;
        touch[g]     = 1'b1;
      end

      // arm sources, the register command last so it wins
      for (int d = 0; d < NUM_DET; d++) begin
        if (det_r[d].valid && det_r[d].group == GROUP_W'(g)) begin
          armed_nxt[g] = 1'b1;
          abs_nxt[g]   = det_abs[d];
          touch[g]     = 1'b1;
        end
      end
      if (rearm_valid_r && rearm_group_r == GROUP_W'(g)) begin
        armed_nxt[g] = 1'b1;
        abs_nxt[g]   = rearm_abs;
        touch[g]     = 1'b1;
      end
      if (cmd_arm_r && cmd_group_r == GROUP_W'(g)) begin
        armed_nxt[g] = 1'b1;
        abs_nxt[g]   = cmd_abs;
        touch[g]     = 1'b1;
      end

      // miss and abort disarm over everything
      if (missed[g] || first_set[g]) begin
        armed_nxt[g] = 1'b0;
        touch[g]     = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Table registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_r       <= '0;
      abs_r       <= '0;
      armed_r     <= '0;
      epoch_r     <= '0;
      class_r     <= '0;
      prio_r      <= '0;
      misses_r    <= '0;
      aborts_r    <= '0;
      min_slack_r <= {NUM_GROUP{SLACK_INIT}};
      cause_r     <= {NUM_GROUP{AC_SW}};
      expired_r   <= '0;
    end else begin
      armed_r <= armed_nxt;
      abs_r   <= abs_nxt;

      // late when time has passed the deadline, stale for one cycle after a change
      for (int g = 0; g < NUM_GROUP; g++) begin
        expired_r[g] <= armed_r[g] && !touch[g] && !late[g][TIME_W-1] && (late[g] != '0);
      end

      if (wr_deadline) rel_r[reg_group] <= i_reg.wdata;
      if (wr_sched) begin
        class_r[reg_group] <= i_reg.wdata[2:0];
        prio_r[reg_group]  <= i_reg.wdata[6:4];
      end

      for (int g = 0; g < NUM_GROUP; g++) begin
        if (missed[g] && misses_r[g] != '1) misses_r[g] <= misses_r[g] + 1'b1;
        if (first_set[g]) epoch_r[g] <= epoch_r[g] + 1'b1;
        if (i_abort_restart.valid && i_abort_restart.groups[g]) begin
          if (aborts_r[g] != '1) aborts_r[g] <= aborts_r[g] + 1'b1;
          cause_r[g] <= i_abort_cause[g];
        end
      end

      if (slack_valid_r && ($signed(done_slack_r) < $signed(min_slack_r[slack_group_r]))) begin
        min_slack_r[slack_group_r] <= done_slack_r;
      end
    end
  end

  // ===========================================================================
  // Detect, done and miss pipelines
  // ===========================================================================

  // The controller's rearm and done records come late in the cycle, so they
  // are registered first with the time of their cycle, and the adder and
  // table write follow one cycle later. GRP_CMD ARM and DISARM take the same
  // stage, so that every arm source keeps its order and priority. An arm taken
  // in the first cycle of its group's abort is dropped here, because that
  // cycle's disarm wins over it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      det_r         <= '0;
      det_time_r    <= '0;
      rearm_valid_r <= 1'b0;
      rearm_group_r <= '0;
      rearm_rel_r   <= '0;
      done_r        <= '0;
      cmd_arm_r     <= 1'b0;
      cmd_disarm_r  <= 1'b0;
      cmd_group_r   <= '0;
      slack_valid_r <= 1'b0;
      slack_group_r <= '0;
      done_slack_r  <= '0;
      det_rel_r     <= '0;
      cmd_rel_r     <= '0;
      o_miss        <= '0;
      o_reg_abort   <= '0;
    end else begin
      det_r <= i_detect;
      for (int d = 0; d < NUM_DET; d++) det_rel_r[d] <= rel_r[i_detect[d].group];
      cmd_rel_r         <= rel_r[reg_group];
      det_time_r        <= i_now;

      rearm_valid_r     <= i_rearm_valid && !first_set[i_rearm_group];
      rearm_group_r     <= i_rearm_group;
      rearm_rel_r       <= i_rearm_rel;
      done_r            <= i_done;
      cmd_arm_r         <= wr_cmd && i_reg.wdata[CMD_ARM] && !first_set[reg_group];
      cmd_disarm_r      <= wr_cmd && i_reg.wdata[CMD_DISARM];
      cmd_group_r       <= reg_group;

      // The slack is formed in the cycle after the record, so that the
      // minimum is written before the next instruction's register read
      // reaches the table, three cycles after the record.
      slack_valid_r     <= done_r.valid && armed_r[done_r.group];
      slack_group_r     <= done_r.group;
      done_slack_r      <= abs_r[done_r.group] - det_time_r;

      o_miss            <= missed;

      o_reg_abort.valid <= wr_cmd && i_reg.wdata[CMD_ABORT];
      o_reg_abort.group <= reg_group;
      o_reg_abort.epoch <= epoch_r[reg_group];
      o_reg_abort.cause <= AC_SW;
    end
  end

  // ===========================================================================
  // Register read
  // ===========================================================================

  always_comb begin
    o_reg.hit   = reg_group_hit;
    o_reg.err   = 1'b0;
    o_reg.rdata = '0;
    case (reg_off)
      GRP_DEADLINE: o_reg.rdata = rel_r[reg_group];
      GRP_SCHED: o_reg.rdata = {25'd0, prio_r[reg_group], 1'b0, class_r[reg_group]};
      GRP_ABS: o_reg.rdata = abs_r[reg_group];
      GRP_STATUS:
      o_reg.rdata = {
        13'd0,
        cause_r[reg_group],
        4'd0,
        epoch_r[reg_group],
        6'd0,
        i_aborting[reg_group],
        armed_r[reg_group]
      };
      GRP_MISSES: o_reg.rdata = {16'd0, misses_r[reg_group]};
      GRP_ABORTS: o_reg.rdata = {16'd0, aborts_r[reg_group]};
      GRP_MIN_SLACK: o_reg.rdata = min_slack_r[reg_group];
      GRP_CMD: o_reg.rdata = '0;
      default: o_reg.err = reg_group_hit;
    endcase
    if (reg_group_hit && i_reg.write &&
        (reg_off == GRP_ABS || reg_off == GRP_STATUS || reg_off == GRP_MISSES ||
         reg_off == GRP_ABORTS || reg_off == GRP_MIN_SLACK)) begin
      o_reg.err = 1'b1;
    end
  end

  assign o_armed = armed_r;
  assign o_abs   = abs_r;
  assign o_epoch = epoch_r;
  assign o_class = class_r;
  assign o_prio  = prio_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_miss_disarmed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_miss & armed_r) == '0);
`endif

endmodule
