// =============================================================================
// ak_fv_abort.sv : abort sequencer stage and release bounds, two groups
// =============================================================================

module ak_fv_abort
  import ak_pkg::*;
  import ak_sched_pkg::*;
#(
    parameter int unsigned ACK_MAX   = KILL_ACK_MAX,
    parameter int unsigned ABORT_MAX = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests of every source, for groups 0 and 1
    input logic [NUM_ABORT_SRC-1:0]              i_req_valid,
    input logic [NUM_ABORT_SRC-1:0]              i_req_group,
    input logic [NUM_ABORT_SRC-1:0][EPOCH_W-1:0] i_req_epoch,
    input logic [              1:0][EPOCH_W-1:0] i_epoch,
    input logic [              1:0]              i_miss,

    // Kill acknowledges
    input logic [NUM_KILL_ACK-1:0] i_kill_ack
);

  localparam int unsigned NG = 2;

  // Stage bounds in cycles: kill length, acceptance to the first kill cycle,
  // acceptance to the restart pulse
  localparam int unsigned KILL_LEN_MAX = ACK_MAX + 2;
  localparam int unsigned QUEUE_MAX    = KILL_LEN_MAX + 3;
  localparam int unsigned RELEASE_MAX  = QUEUE_MAX + KILL_LEN_MAX;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  abort_req_t   [NUM_ABORT_SRC-1:0]              req;
  logic         [    NUM_GROUP-1:0][EPOCH_W-1:0] epoch;
  kill_t                                         kill;
  group_set_t                                    first;
  group_set_t                                    park;
  group_set_t                                    restart;
  abort_cause_e [    NUM_GROUP-1:0]              cause;
  group_set_t                                    rearm;
  logic         [    NUM_GROUP-1:0]              miss;
  logic         [    NUM_GROUP-1:0]              accepted;
  logic         [    NUM_GROUP-1:0]              aborting;
  logic                                          busy;

  always_comb begin
    epoch = '0;
    miss  = '0;
    for (int g = 0; g < NG; g++) miss[g] = i_miss[g];
    for (int g = 0; g < NG; g++) epoch[g] = i_epoch[g];
    for (int k = 0; k < NUM_ABORT_SRC; k++) begin
      req[k].valid = i_req_valid[k];
      req[k].group = GROUP_W'(i_req_group[k]);
      req[k].epoch = i_req_epoch[k];
      req[k].cause = AC_SW;
    end
  end

  ak_sched_abort u_abort (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (req),
      .i_miss    (miss),
      .i_epoch   (epoch),
      .o_kill    (kill),
      .i_kill_ack(i_kill_ack),
      .o_first   (first),
      .o_park    (park),
      .o_restart (restart),
      .o_cause   (cause),
      .o_rearm   (rearm),
      .o_accepted(accepted),
      .o_aborting(aborting),
      .o_busy    (busy)
  );

  // ===========================================================================
  // Sequence phases seen at the outputs
  // ===========================================================================

  logic          in_wait;
  logic          idle;
  logic [NG-1:0] in_seq;
  logic [NG-1:0] queued;

  always_comb begin
    in_wait = kill.valid && !first.valid && !restart.valid;
    idle    = !kill.valid && !rearm.valid;
    for (int g = 0; g < NG; g++) begin
      in_seq[g] = (kill.valid || rearm.valid) && kill.groups[g];
      queued[g] = aborting[g] && !in_seq[g];
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic               init_done_r = 1'b0;
  logic [   5:0]      kill_len_r;
  logic               ack_seen_r;
  logic               restart_r;
  logic               rearm_r;
  logic [NG-1:0]      take_r;
  logic [NG-1:0]      owed_r;
  logic [NG-1:0][6:0] wait_r;

  // kill_len_r is 0 in the first kill cycle. wait_r is 1 in the cycle after
  // the acceptance and clears after the restart pulse.
  always_ff @(posedge i_clk) begin
    init_done_r <= 1'b1;
    if (!i_rst_n) begin
      kill_len_r <= '0;
      ack_seen_r <= 1'b0;
      restart_r  <= 1'b0;
      rearm_r    <= 1'b0;
      take_r     <= '0;
      owed_r     <= '0;
      wait_r     <= '0;
    end else begin
      if (!kill.valid) kill_len_r <= '0;
      else if (kill_len_r != '1) kill_len_r <= kill_len_r + 1'b1;
      ack_seen_r <= in_wait && (&i_kill_ack);
      restart_r  <= restart.valid;
      rearm_r    <= rearm.valid;
      for (int g = 0; g < NG; g++) begin
        take_r[g] <= idle && queued[g];
        if (rearm.valid && rearm.groups[g]) begin
          owed_r[g] <= 1'b0;
          wait_r[g] <= '0;
        end else if (accepted[g]) begin
          owed_r[g] <= 1'b1;
          wait_r[g] <= 7'd1;
        end else if (owed_r[g] && wait_r[g] != '1) begin
          wait_r[g] <= wait_r[g] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == init_done_r);
    // every unit acknowledges a kill within ACK_MAX cycles and holds it
    if (kill.valid && kill_len_r >= 6'(ACK_MAX)) assume (&i_kill_ack);
  end

  always_comb begin
    if (i_rst_n) begin
      // kill stage
      p_kill_first : assert (!first.valid || (kill.valid && kill_len_r == '0));
      p_kill_wait : assert (!in_wait || (kill_len_r >= 6'd1 && kill_len_r <= 6'(ACK_MAX)));
      p_kill_len : assert (!kill.valid || kill_len_r < 6'(KILL_LEN_MAX));

      // restart stage
      p_restart_ack : assert (!ack_seen_r || restart.valid);
      p_restart_kill : assert (!restart.valid || (kill.valid && kill_len_r >= 6'd2));
      p_rearm_next : assert (rearm.valid == restart_r);
      p_rearm_idle : assert (!rearm_r || idle);
    end
  end

  for (genvar g = 0; g < NG; g++) begin : g_group
    always_comb begin
      if (i_rst_n) begin
        // take stage
        p_take_idle : assert (!take_r[g] || (first.valid && first.groups[g]));
        p_owed : assert (owed_r[g] == (queued[g] || in_seq[g]));
        p_queue_idle : assert (!(queued[g] && idle) || wait_r[g] <= 7'(QUEUE_MAX - 1));
        p_queue_kill :
        assert (!(queued[g] && kill.valid) || wait_r[g] <= 7'(kill_len_r) + 7'd1);
        p_queue_rearm : assert (!(queued[g] && rearm.valid) || wait_r[g] <= 7'(QUEUE_MAX - 2));

        // release
        p_release_seq :
        assert (!(in_seq[g] && kill.valid) || wait_r[g] <= 7'(QUEUE_MAX) + 7'(kill_len_r));
        p_release_bound : assert (wait_r[g] <= 7'(RELEASE_MAX));
        p_abort_bound : assert (wait_r[g] <= 7'(ABORT_MAX));
      end
    end
  end
`else
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  m_kill_ack :
  assume property (kill.valid && kill_len_r >= 6'(ACK_MAX) |-> &i_kill_ack);

  s_kill_first : assert property (first.valid |-> kill.valid && !$past(kill.valid));
  s_kill_len : assert property (first.valid |-> ##[1:KILL_LEN_MAX] !kill.valid);
  s_restart_ack : assert property (in_wait && (&i_kill_ack) |=> restart.valid);
  s_restart_kill : assert property (restart.valid |-> kill.valid ##1 !kill.valid && rearm.valid);
  s_rearm_idle : assert property (rearm.valid |=> idle);

  for (genvar g = 0; g < NG; g++) begin : g_group
    s_take_idle : assert property (idle && queued[g] |=> first.valid && first.groups[g]);
    s_queue_bound :
    assert property (accepted[g] |-> ##[1:QUEUE_MAX] (first.valid && first.groups[g]));
    s_release_bound :
    assert property (accepted[g] |-> ##[1:RELEASE_MAX] (rearm.valid && rearm.groups[g]));
    s_abort_bound :
    assert property (accepted[g] |-> ##[1:ABORT_MAX] (rearm.valid && rearm.groups[g]));
  end
`endif

endmodule
