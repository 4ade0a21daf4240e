// =============================================================================
// ak_sched_abort.sv : abort request queue and sequencer
// =============================================================================

module ak_sched_abort
  import ak_pkg::*;
  import ak_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests, lower index first within a cycle
    input abort_req_t [NUM_ABORT_SRC-1:0]              i_req,
    input logic       [    NUM_GROUP-1:0][EPOCH_W-1:0] i_epoch,

    // Kill handshake
    output kill_t                    o_kill,
    input  logic  [NUM_KILL_ACK-1:0] i_kill_ack,

    // Sequence steps
    output group_op_t    o_first,
    output group_op_t    o_park,
    output group_op_t    o_restart,
    output abort_cause_e o_cause,
    output group_op_t    o_rearm,

    // Status
    output logic [NUM_GROUP-1:0] o_accepted,
    output logic [NUM_GROUP-1:0] o_aborting,
    output logic                 o_busy
);

  localparam int unsigned PTR_W = GROUP_W;
  localparam int unsigned CNT_W = GROUP_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_FIRST   = 3'd1,
    ST_WAIT    = 3'd2,
    ST_RESTART = 3'd3,
    ST_REARM   = 3'd4
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                                        state_r;
  logic         [      GROUP_W-1:0]              group_r;
  abort_cause_e                                  cause_r;

  logic         [    NUM_GROUP-1:0][GROUP_W-1:0] fifo_group_r;
  abort_cause_e [    NUM_GROUP-1:0]              fifo_cause_r;
  logic         [        PTR_W-1:0]              rd_ptr_r;
  logic         [        PTR_W-1:0]              wr_ptr_r;
  logic         [        CNT_W-1:0]              count_r;
  logic         [    NUM_GROUP-1:0]              queued_r;

  logic         [NUM_ABORT_SRC-1:0]              accept;
  logic         [NUM_ABORT_SRC-1:0][  PTR_W-1:0] slot;
  logic         [        CNT_W-1:0]              num_accept;
  logic                                          pop;
  logic                                          active;

  assign active = (state_r != ST_IDLE);
  assign pop    = (state_r == ST_IDLE) && (count_r != '0);

  // ===========================================================================
  // Request filter
  // ===========================================================================

  // A stale epoch, a queued group, the group in service, or a second request
  // for one group in the same cycle is dropped.
  always_comb begin
    accept     = '0;
    slot       = '0;
    num_accept = '0;
    for (int k = 0; k < NUM_ABORT_SRC; k++) begin
      logic take;
      take = i_req[k].valid &&
             (i_req[k].epoch == i_epoch[i_req[k].group]) &&
             !queued_r[i_req[k].group] &&
             !(active && group_r == i_req[k].group);
      for (int j = 0; j < k; j++) begin
        if (accept[j] && i_req[j].group == i_req[k].group) take = 1'b0;
      end
      accept[k]  = take;
      slot[k]    = wr_ptr_r + PTR_W'(num_accept);
      num_accept = num_accept + CNT_W'(take);
    end
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_group_r <= '0;
      fifo_cause_r <= {NUM_GROUP{AC_SW}};
      rd_ptr_r     <= '0;
      wr_ptr_r     <= '0;
      count_r      <= '0;
      queued_r     <= '0;
    end else begin
      for (int k = 0; k < NUM_ABORT_SRC; k++) begin
        if (accept[k]) begin
          fifo_group_r[slot[k]] <= i_req[k].group;
          fifo_cause_r[slot[k]] <= i_req[k].cause;
          queued_r[i_req[k].group] <= 1'b1;
        end
      end
      if (pop) begin
        queued_r[fifo_group_r[rd_ptr_r]] <= 1'b0;
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      wr_ptr_r <= wr_ptr_r + PTR_W'(num_accept);
      count_r  <= count_r + num_accept - CNT_W'(pop);
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      group_r <= '0;
      cause_r <= AC_SW;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (pop) begin
            state_r <= ST_FIRST;
            group_r <= fifo_group_r[rd_ptr_r];
            cause_r <= fifo_cause_r[rd_ptr_r];
          end
        end
        ST_FIRST:   state_r <= ST_WAIT;
        // the first kill cycle is skipped because a registered acknowledge
        // still reflects the cycle before kill
        ST_WAIT:    if (&i_kill_ack) state_r <= ST_RESTART;
        ST_RESTART: state_r <= ST_REARM;
        ST_REARM:   state_r <= ST_IDLE;
        default:    state_r <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_kill.valid    = (state_r == ST_FIRST) || (state_r == ST_WAIT) || (state_r == ST_RESTART);
  assign o_kill.groups   = {{(NUM_GROUP - 1) {1'b0}}, 1'b1} << group_r;
  assign o_first.valid   = (state_r == ST_FIRST);
  assign o_first.group   = group_r;
  assign o_park.valid    = o_kill.valid;
  assign o_park.group    = group_r;
  assign o_restart.valid = (state_r == ST_RESTART);
  assign o_restart.group = group_r;
  assign o_cause         = cause_r;
  assign o_rearm.valid   = (state_r == ST_REARM);
  assign o_rearm.group   = group_r;

  always_comb begin
    o_accepted = '0;
    for (int k = 0; k < NUM_ABORT_SRC; k++) begin
      if (accept[k]) o_accepted[i_req[k].group] = 1'b1;
    end
  end

  always_comb begin
    o_aborting = queued_r;
    if (active) o_aborting[group_r] = 1'b1;
  end

  assign o_busy = active || (count_r != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(NUM_GROUP));
  a_kill_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_kill.valid
  ) |-> !o_kill.valid ##1 !o_kill.valid);
  a_kill_group_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill.valid && $past(
      o_kill.valid
  ) |-> $stable(
      o_kill.groups
  ));
  a_queued_not_in_service :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active |-> !queued_r[group_r]);
`endif

endmodule
