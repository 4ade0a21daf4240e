// =============================================================================
// ak_fv_pick.sv : earliest-deadline pick harness, two contexts
// =============================================================================

module ak_fv_pick
  import ak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Contexts 0 and 1, each bound to group 0 or 1
    input logic [1:0] i_ctx_group,
    input logic [1:0] i_ready,
    input logic [1:0] i_running,

    // Group table of groups 0 and 1
    input logic [1:0]             i_armed,
    input logic [1:0][TIME_W-1:0] i_abs,
    input logic [1:0][       2:0] i_class,
    input logic [1:0][       2:0] i_prio
);

  localparam int unsigned NC = 2;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [  NUM_CTX-1:0][GROUP_W-1:0] ctx_group;
  logic [  NUM_CTX-1:0]              ready;
  logic [  NUM_CTX-1:0]              running;
  logic [NUM_GROUP-1:0]              armed;
  logic [NUM_GROUP-1:0][ TIME_W-1:0] abs_deadline;
  logic [NUM_GROUP-1:0][        2:0] period;
  logic [NUM_GROUP-1:0][        2:0] prio;
  logic                              pick1_valid;
  logic [    CTX_W-1:0]              pick1;
  logic                              pick2_valid;
  logic [    CTX_W-1:0]              pick2;
  logic                              run_first;

  always_comb begin
    ctx_group    = '0;
    ready        = '0;
    running      = '0;
    armed        = '0;
    abs_deadline = '0;
    period       = '0;
    prio         = '0;
    for (int c = 0; c < NC; c++) begin
      ctx_group[c] = GROUP_W'(i_ctx_group[c]);
      ready[c]     = i_ready[c];
      running[c]   = i_running[c];
    end
    for (int g = 0; g < NC; g++) begin
      armed[g]        = i_armed[g];
      abs_deadline[g] = i_abs[g];
      period[g]       = i_class[g];
      prio[g]         = i_prio[g];
    end
  end

  ak_sched_pick u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx_group  (ctx_group),
      .i_ready      (ready),
      .i_running    (running),
      .i_armed      (armed),
      .i_abs        (abs_deadline),
      .i_class      (period),
      .i_prio       (prio),
      .o_pick1_valid(pick1_valid),
      .o_pick1_ctx  (pick1),
      .o_pick2_valid(pick2_valid),
      .o_pick2_ctx  (pick2),
      .o_run_first  (run_first)
  );

  // ===========================================================================
  // Keys as the specification orders them
  // ===========================================================================

  typedef struct packed {
    logic              armed;
    logic [TIME_W-1:0] deadline;
    logic [2:0]        period;
    logic [2:0]        prio;
  } key_t;

  function automatic logic ranks_ahead(input key_t a, input key_t b, input logic a_lower);
    logic [TIME_W-1:0] diff;
    diff = a.deadline - b.deadline;
    if (a.armed != b.armed) return a.armed;
    if (a.armed && diff != '0) return diff[TIME_W-1];
    if (a.period != b.period) return a.period < b.period;
    if (a.prio != b.prio) return a.prio > b.prio;
    return a_lower;
  endfunction

  logic          init_done_r = 1'b0;
  key_t [NC-1:0] key;
  key_t [NC-1:0] key_1r;
  key_t [NC-1:0] key_2r;
  logic [NC-1:0] ready_r;
  logic [NC-1:0] running_r;
  logic [   1:0] rst_count_r;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      key[c].armed    = i_armed[i_ctx_group[c]];
      key[c].deadline = i_abs[i_ctx_group[c]];
      key[c].period   = i_class[i_ctx_group[c]];
      key[c].prio     = i_prio[i_ctx_group[c]];
    end
  end

  // The choice registered at an edge uses READY of that cycle and keys of two
  // cycles before
  always_ff @(posedge i_clk) begin
    init_done_r <= 1'b1;
    key_1r      <= key;
    key_2r      <= key_1r;
    ready_r     <= i_ready;
    running_r   <= i_running;
    if (!i_rst_n) rst_count_r <= '0;
    else if (rst_count_r != 2'd3) rst_count_r <= rst_count_r + 1'b1;
  end

  logic [NC-1:0] ahead_r;

  // Deadlines exactly 2^31 apart are each earlier than the other, so the pair
  // is ordered once, context 0 against context 1, as the design does
  always_ff @(posedge i_clk) begin
    ahead_r[0] <= ranks_ahead(key_2r[0], key_2r[1], 1'b1);
    ahead_r[1] <= !ranks_ahead(key_2r[0], key_2r[1], 1'b1);
  end

  // ===========================================================================
  // Environment and properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == init_done_r);
    assume (!(i_running[0] && i_running[1]));

    if (i_rst_n && rst_count_r == 2'd3) begin
      p_pick_some : assert (pick1_valid == (ready_r != '0));
      p_pick_ready : assert (!pick1_valid || (32'(pick1) < NC && ready_r[pick1[0]]));
      p_pick_second : assert (pick2_valid == (ready_r == '1));
      p_pick2_other : assert (!pick2_valid || (32'(pick2) < NC && pick2 != pick1));
      p_pick_order : assert (!(pick1_valid && ready_r == '1) || ahead_r[pick1[0]]);
      // the running context continues at a yield when it ranks first
      p_run_first :
      assert (run_first == ((running_r[0] && (!ready_r[1] || ahead_r[0])) ||
                                         (running_r[1] && (!ready_r[0] || ahead_r[1]))));
    end
  end
`else
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); m_one_running :
  assume property (!(i_running[0] && i_running[1]));

  s_pick_some :
  assert property (rst_count_r == 2'd3 |-> pick1_valid == $past(i_ready != '0));
  s_pick_ready :
  assert property (pick1_valid |-> 32'(pick1) < NC && (pick1[0] ? $past(
      i_ready[1]
  ) : $past(
      i_ready[0]
  )));
  s_pick_second :
  assert property (rst_count_r == 2'd3 |-> pick2_valid == $past(i_ready == '1));
  s_pick2_other :
  assert property (pick2_valid |-> 32'(pick2) < NC && pick2 != pick1);
  s_pick_order :
  assert property (rst_count_r == 2'd3 && pick1_valid && $past(
      i_ready
  ) == '1 |-> (pick1[0] ? !ranks_ahead(
      $past(key[0], 3), $past(key[1], 3), 1'b1
  ) : ranks_ahead(
      $past(key[0], 3), $past(key[1], 3), 1'b1
  )));
  s_run_first :
  assert property (rst_count_r == 2'd3 |-> run_first == (($past(
      i_running[0]
  ) && (!$past(
      i_ready[1]
  ) || ranks_ahead(
      $past(key[0], 3), $past(key[1], 3), 1'b1
  ))) || ($past(
      i_running[1]
  ) && (!$past(
      i_ready[0]
  ) || !ranks_ahead(
      $past(key[0], 3), $past(key[1], 3), 1'b1
  )))));
`endif

endmodule
