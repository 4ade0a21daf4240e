// =============================================================================
// ak_sched_abort.sv : abort pending set and sequencer
// =============================================================================

module ak_sched_abort
  import ak_pkg::*;
  import ak_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests, lower index first for the cause, then the watchdog set
    input abort_req_t [NUM_ABORT_SRC-1:0]              i_req,
    input logic       [    NUM_GROUP-1:0]              i_miss,
    input logic       [    NUM_GROUP-1:0][EPOCH_W-1:0] i_epoch,

    // Kill handshake
    output kill_t                    o_kill,
    input  logic  [NUM_KILL_ACK-1:0] i_kill_ack,

    // Sequence steps
    output group_set_t                   o_first,
    output group_set_t                   o_park,
    output group_set_t                   o_restart,
    output abort_cause_e [NUM_GROUP-1:0] o_cause,
    output group_set_t                   o_rearm,

    // Status
    output logic [NUM_GROUP-1:0] o_accepted,
    output logic [NUM_GROUP-1:0] o_aborting,
    output logic                 o_busy
);

  // The watchdog set ranks after the controller, bounds and DMA requests and
  // ahead of the register command
  localparam int unsigned MISS_RANK = 3;

  // Longest kill, first cycle to restart step, and longest release of an
  // accepted request: one whole sequence in progress, then its own
  localparam int unsigned KILL_MAX = KILL_ACK_MAX + 2;
  localparam int unsigned RELEASE_MAX = 2 * KILL_ACK_MAX + 7;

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

  state_e                           state_r;
  logic         [    NUM_GROUP-1:0] set_r;
  abort_cause_e [    NUM_GROUP-1:0] cause_r;
  logic         [    NUM_GROUP-1:0] pending_r;
  abort_cause_e [    NUM_GROUP-1:0] pend_cause_r;

  logic                             active;
  logic                             take;
  logic         [    NUM_GROUP-1:0] request;
  abort_cause_e [    NUM_GROUP-1:0] request_cause;
  logic         [    NUM_GROUP-1:0] accept;
  logic         [NUM_ABORT_SRC-1:0] current;

  assign active = (state_r != ST_IDLE);
  assign take   = (state_r == ST_IDLE) && (pending_r != '0);

  // ===========================================================================
  // Request filter
  // ===========================================================================

  always_comb begin
    for (int k = 0; k < NUM_ABORT_SRC; k++) begin
      current[k] = i_req[k].valid && (i_req[k].epoch == i_epoch[i_req[k].group]);
    end
  end

  // The highest-ranked request of each group gives the cause. A watchdog miss
  // needs no epoch check, because an armed deadline always belongs to the
  // current epoch (the first cycle of an abort disarms it).
  always_comb begin
    for (int g = 0; g < NUM_GROUP; g++) begin
      request[g]       = 1'b0;
      request_cause[g] = AC_SW;
      for (int k = NUM_ABORT_SRC - 1; k >= 0; k--) begin
        if (k == MISS_RANK - 1 && i_miss[g]) begin
          request[g]       = 1'b1;
          request_cause[g] = AC_MISS;
        end
        if (current[k] && i_req[k].group == GROUP_W'(g)) begin
          request[g]       = 1'b1;
          request_cause[g] = i_req[k].cause;
        end
      end
    end
  end

  // A group already pending or in the sequence drops the request
  assign accept = request & ~pending_r & ~(active ? set_r : '0);

  // ===========================================================================
  // Pending set
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      pend_cause_r <= {NUM_GROUP{AC_SW}};
    end else begin
      pending_r <= (take ? '0 : pending_r) | accept;
      for (int g = 0; g < NUM_GROUP; g++) begin
        if (accept[g]) pend_cause_r[g] <= request_cause[g];
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      set_r   <= '0;
      cause_r <= {NUM_GROUP{AC_SW}};
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (take) begin
            state_r <= ST_FIRST;
            set_r   <= pending_r;
            cause_r <= pend_cause_r;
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

  assign o_kill.valid = (state_r == ST_FIRST) || (state_r == ST_WAIT) || (state_r == ST_RESTART);
  assign o_kill.groups = set_r;
  assign o_first.valid = (state_r == ST_FIRST);
  assign o_first.groups = set_r;
  assign o_park.valid = o_kill.valid;
  assign o_park.groups = set_r;
  assign o_restart.valid = (state_r == ST_RESTART);
  assign o_restart.groups = set_r;
  assign o_cause = cause_r;
  assign o_rearm.valid = (state_r == ST_REARM);
  assign o_rearm.groups = set_r;

  assign o_accepted = accept;
  assign o_aborting = pending_r | (active ? set_r : '0);
  assign o_busy = active || (pending_r != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [7:0] kill_len_r;
  logic [NUM_GROUP-1:0][7:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_len_r <= '0;
      wait_r     <= '0;
    end else begin
      kill_len_r <= o_kill.valid ? kill_len_r + 8'd1 : '0;
      for (int g = 0; g < NUM_GROUP; g++) begin
        if (o_restart.valid && set_r[g]) wait_r[g] <= '0;
        else if (accept[g]) wait_r[g] <= 8'd1;
        else if (wait_r[g] != '0 && wait_r[g] != '1) wait_r[g] <= wait_r[g] + 8'd1;
      end
    end
  end

  // Checks that look back need $past(i_rst_n), because $past after a reset of
  // one cycle returns the value from before it
  a_kill_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      o_kill.valid
  ) |-> !o_kill.valid ##1 !o_kill.valid);
  a_kill_set_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_kill.valid && $past(
      o_kill.valid
  ) |-> $stable(
      o_kill.groups
  ));
  a_kill_set_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill.valid |-> o_kill.groups != '0);
  a_pending_not_in_service :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active |-> (pending_r & set_r) == '0);
  // Every unit acknowledges within KILL_ACK_MAX cycles of the first kill cycle
  a_kill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_len_r <= 8'(KILL_MAX));
  // An accepted request reaches its restart step within one sequence in
  // progress and its own
  for (genvar g = 0; g < NUM_GROUP; g++) begin : g_release
    a_release_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[g] <= 8'(RELEASE_MAX));
  end
`endif

endmodule
