// =============================================================================
// ak_fv_abort.sv : abort sequencer service-time harness, two groups
// =============================================================================

module ak_fv_abort
  import ak_pkg::*;
  import ak_sched_pkg::*;
#(
    parameter int unsigned ACK_MAX   = 20,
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
  // Service time of each group
  // ===========================================================================

  logic               init_done_r = 1'b0;
  logic [NG-1:0][6:0] wait_r;
  logic [NG-1:0]      pending_r;
  logic [   5:0]      kill_len_r;

  always_ff @(posedge i_clk) begin
    init_done_r <= 1'b1;
    if (!i_rst_n) begin
      wait_r     <= '0;
      pending_r  <= '0;
      kill_len_r <= '0;
    end else begin
      for (int g = 0; g < NG; g++) begin
        if (restart.valid && restart.groups[g]) begin
          pending_r[g] <= 1'b0;
          wait_r[g]    <= '0;
        end else if (accepted[g]) begin
          pending_r[g] <= 1'b1;
          wait_r[g]    <= 7'd1;
        end else if (pending_r[g] && wait_r[g] != '1) begin
          wait_r[g] <= wait_r[g] + 1'b1;
        end
      end
      if (!kill.valid) kill_len_r <= '0;
      else if (kill_len_r != '1) kill_len_r <= kill_len_r + 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == init_done_r);
    // every unit acknowledges a kill within ACK_MAX cycles and holds it
    if (kill.valid && kill_len_r >= 6'(ACK_MAX)) assume (&i_kill_ack);
  end

  for (genvar g = 0; g < NG; g++) begin : g_group
    always_comb begin
      if (i_rst_n) begin
        p_abort_bound : assert (wait_r[g] <= 7'(ABORT_MAX));
      end
    end
  end
`else
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); m_kill_ack :
  assume property (kill.valid && kill_len_r >= 6'(ACK_MAX) |-> &i_kill_ack);

  for (genvar g = 0; g < NG; g++) begin : g_group
    s_abort_bound :
    assert property (accepted[g] |-> ##[1:ABORT_MAX] (restart.valid && restart.groups[g]));
  end
`endif

endmodule
