// =============================================================================
// ak_sched_pick.sv : earliest-deadline pick over all context pairs
// =============================================================================

module ak_sched_pick
  import ak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Context binding and state
    input logic [NUM_CTX-1:0][GROUP_W-1:0] i_ctx_group,
    input logic [NUM_CTX-1:0]              i_ready,
    input logic [NUM_CTX-1:0]              i_running,

    // Group table
    input logic [NUM_GROUP-1:0]             i_armed,
    input logic [NUM_GROUP-1:0][TIME_W-1:0] i_abs,
    input logic [NUM_GROUP-1:0][       2:0] i_class,
    input logic [NUM_GROUP-1:0][       2:0] i_prio,

    // Registered choices
    output logic             o_pick1_valid,
    output logic [CTX_W-1:0] o_pick1_ctx,
    output logic             o_pick2_valid,
    output logic [CTX_W-1:0] o_pick2_ctx,
    output logic             o_run_first
);

  // ===========================================================================
  // Keys kept beside each context
  // ===========================================================================

  logic [NUM_CTX-1:0]             key_armed_r;
  logic [NUM_CTX-1:0][TIME_W-1:0] key_deadline_r;
  logic [NUM_CTX-1:0][       2:0] key_class_r;
  logic [NUM_CTX-1:0][       2:0] key_prio_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_armed_r    <= '0;
      key_deadline_r <= '0;
      key_class_r    <= '0;
      key_prio_r     <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        key_armed_r[c]    <= i_armed[i_ctx_group[c]];
        key_deadline_r[c] <= i_abs[i_ctx_group[c]];
        key_class_r[c]    <= i_class[i_ctx_group[c]];
        key_prio_r[c]     <= i_prio[i_ctx_group[c]];
      end
    end
  end

  // ===========================================================================
  // Pairwise order
  // ===========================================================================

  // ahead_of_r[i][j] is set when context i ranks ahead of context j. Only i < j
  // is compared, the other half is its complement.
  logic [NUM_CTX-1:0][NUM_CTX-1:0] ahead_of;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] ahead_of_r;

  always_comb begin
    ahead_of = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      for (int j = i + 1; j < NUM_CTX; j++) begin
        logic [TIME_W-1:0] diff;
        logic              ahead;
        diff = key_deadline_r[i] - key_deadline_r[j];
        if (key_armed_r[i] != key_armed_r[j]) begin
          ahead = key_armed_r[i];
        end else if (key_armed_r[i] && diff != '0) begin
          ahead = diff[TIME_W-1];
        end else if (key_class_r[i] != key_class_r[j]) begin
          ahead = key_class_r[i] < key_class_r[j];
        end else if (key_prio_r[i] != key_prio_r[j]) begin
          ahead = key_prio_r[i] > key_prio_r[j];
        end else begin
          ahead = 1'b1;
        end
        ahead_of[i][j] = ahead;
        ahead_of[j][i] = !ahead;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ahead_of_r <= '0;
    else ahead_of_r <= ahead_of;
  end

  // ===========================================================================
  // First and second choice
  // ===========================================================================

  // Deadlines more than 2^31 apart have no consistent order. If no context
  // beats every other, the lowest-numbered candidate is taken so that the
  // controller never idles with a READY context.
  function automatic logic [NUM_CTX-1:0] choose(input logic [NUM_CTX-1:0] cand,
                                                input logic [NUM_CTX-1:0][NUM_CTX-1:0] order);
    logic [NUM_CTX-1:0] win;
    logic [NUM_CTX-1:0] low;
    win = '0;
    low = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      logic all;
      all = cand[i];
      for (int j = 0; j < NUM_CTX; j++) begin
        if (j != i && cand[j] && !order[i][j]) all = 1'b0;
      end
      win[i] = all;
    end
    for (int i = NUM_CTX - 1; i >= 0; i--) begin
      if (cand[i]) low = NUM_CTX'(1) << i;
    end
    return (win != '0) ? win : low;
  endfunction

  function automatic logic [CTX_W-1:0] index(input logic [NUM_CTX-1:0] onehot);
    logic [CTX_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (onehot[i]) idx = CTX_W'(i);
    end
    return idx;
  endfunction

  logic [NUM_CTX-1:0] first;
  logic [NUM_CTX-1:0] second;
  logic               run_first;

  always_comb begin
    first     = choose(i_ready, ahead_of_r);
    second    = choose(i_ready & ~first, ahead_of_r);
    run_first = 1'b0;
    for (int r = 0; r < NUM_CTX; r++) begin
      if (i_running[r]) begin
        run_first = 1'b1;
        for (int j = 0; j < NUM_CTX; j++) begin
          if (j != r && i_ready[j] && !ahead_of_r[r][j]) run_first = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pick1_valid <= 1'b0;
      o_pick1_ctx   <= '0;
      o_pick2_valid <= 1'b0;
      o_pick2_ctx   <= '0;
      o_run_first   <= 1'b0;
    end else begin
      o_pick1_valid <= |first;
      o_pick1_ctx   <= index(first);
      o_pick2_valid <= |second;
      o_pick2_ctx   <= index(second);
      o_run_first   <= run_first;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_picks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick1_valid && o_pick2_valid |-> o_pick1_ctx != o_pick2_ctx);
  a_pick2_needs_pick1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick2_valid |-> o_pick1_valid);
  a_one_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_running));
`endif

endmodule
