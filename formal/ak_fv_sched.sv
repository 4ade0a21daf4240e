// =============================================================================
// ak_fv_sched.sv : ak_sched pick and abort harness, two contexts
// =============================================================================

module ak_fv_sched
  import ak_pkg::*;
  import ak_sched_pkg::*;
#(
    parameter int unsigned ACK_MAX   = 20,
    parameter int unsigned ABORT_MAX = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Controller
    input logic              i_leave_valid,
    input logic [       2:0] i_leave_kind,
    input logic              i_leave_ctx,
    input logic [       1:0] i_leave_mask,
    input logic              i_run_valid,
    input logic              i_run_ctx,
    input logic              i_post_valid,
    input logic              i_post_ctx,
    input logic              i_rearm_valid,
    input logic              i_rearm_group,
    input logic [TIME_W-1:0] i_rearm_rel,

    // Register writes to contexts and groups 0 and 1: context control,
    // context group, group schedule, group deadline, group command, wake mask
    input logic            i_reg_valid,
    input logic [     2:0] i_reg_sel,
    input logic            i_reg_index,
    input logic [XLEN-1:0] i_reg_wdata,

    // Abort requests and detects
    input logic               i_abort_valid,
    input logic               i_abort_group,
    input logic [EPOCH_W-1:0] i_abort_epoch,
    input logic [        2:0] i_abort_cause,
    input logic               i_dma_valid,
    input logic               i_dma_group,
    input logic [EPOCH_W-1:0] i_dma_epoch,
    input logic               i_detect_valid,
    input logic               i_detect_group,

    // Kill acknowledges
    input logic [NUM_KILL_ACK-1:0] i_kill_ack
);

  localparam int unsigned NC = 2;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  ctl2sched_t                  ctl;
  sched2ctl_t                  sched;
  abort_req_t                  abort_ctl;
  abort_req_t                  abort_dma;
  ev_post_t   [2*NUM_CHAN-1:0] dfe_ev;
  bus_req_t                    reg_req;
  bus_rsp_t                    reg_rsp;
  kill_t                       kill;
  logic       [  NUM_UNIT-1:0] cpl_ready;
  logic                        cpl_valid;
  cpl_t                        cpl;
  logic                        rearm_valid;
  logic       [ NUM_GROUP-1:0] rearm_groups;
  logic       [   NUM_IRQ-1:0] irq_set;
  logic       [    TIME_W-1:0] now;
  logic                        quiet;

  always_comb begin
    ctl             = '0;
    ctl.leave_valid = i_leave_valid;
    ctl.leave_kind  = leave_e'(i_leave_kind);
    ctl.leave_ctx   = CTX_W'(i_leave_ctx);
    ctl.leave_mask  = NUM_EVENT'({i_leave_mask[1], 7'd0, i_leave_mask[0]}) << EV_SW;
    ctl.run_valid   = i_run_valid;
    ctl.run_ctx     = CTX_W'(i_run_ctx);
    ctl.post_valid  = i_post_valid;
    ctl.post_ctx    = CTX_W'(i_post_ctx);
    ctl.rearm_valid = i_rearm_valid;
    ctl.rearm_group = GROUP_W'(i_rearm_group);
    ctl.rearm_rel   = i_rearm_rel;

    reg_req         = '0;
    reg_req.valid   = i_reg_valid;
    reg_req.write   = 1'b1;
    reg_req.strobe  = 4'hF;
    reg_req.wdata   = i_reg_wdata;
    case (i_reg_sel)
      3'd0:
      reg_req.addr = REG_BASE + ADDR_W'(REG_CTX_OFF) + ADDR_W'({i_reg_index, 6'h00}) + ADDR_W'(CTX_CTRL);
      3'd1: begin
        reg_req.addr  = REG_BASE + ADDR_W'(REG_CTX_OFF) + ADDR_W'({i_reg_index, 6'h00}) + ADDR_W'(CTX_GROUP);
        reg_req.wdata = XLEN'(i_reg_wdata[0]);
      end
      3'd2:
      reg_req.addr = REG_BASE + ADDR_W'(REG_GROUP_OFF) + ADDR_W'({i_reg_index, 5'h00}) + ADDR_W'(GRP_SCHED);
      3'd5:
      reg_req.addr = REG_BASE + ADDR_W'(REG_CTX_OFF) + ADDR_W'({i_reg_index, 6'h00}) + ADDR_W'(CTX_WAKE);
      3'd3:
      reg_req.addr = REG_BASE + ADDR_W'(REG_GROUP_OFF) + ADDR_W'({i_reg_index, 5'h00}) + ADDR_W'(GRP_DEADLINE);
      default:
      reg_req.addr = REG_BASE + ADDR_W'(REG_GROUP_OFF) + ADDR_W'({i_reg_index, 5'h00}) + ADDR_W'(GRP_CMD);
    endcase

    abort_ctl       = '0;
    abort_ctl.valid = i_abort_valid;
    abort_ctl.group = GROUP_W'(i_abort_group);
    abort_ctl.epoch = i_abort_epoch;
    abort_ctl.cause = abort_cause_e'(i_abort_cause);
    abort_dma       = '0;
    abort_dma.valid = i_dma_valid;
    abort_dma.group = GROUP_W'(i_dma_group);
    abort_dma.epoch = i_dma_epoch;
    abort_dma.cause = AC_DMA;

    dfe_ev          = '0;
    dfe_ev[0].valid = i_detect_valid;
    dfe_ev[0].group = GROUP_W'(i_detect_group);
    dfe_ev[0].ev    = EV_DETECT0;
  end

  ak_sched u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctl        (ctl),
      .o_sched      (sched),
      .i_abort_ctl  (abort_ctl),
      .i_fault      ('0),
      .i_abort_dma  (abort_dma),
      .i_dfe_ev     (dfe_ev),
      .i_mem_ev     ('0),
      .i_cpl_valid  ('0),
      .i_cpl        ('0),
      .o_cpl_ready  (cpl_ready),
      .o_cpl_valid  (cpl_valid),
      .o_cpl        (cpl),
      .o_kill       (kill),
      .i_kill_ack   (i_kill_ack),
      .o_rearm_valid(rearm_valid),
      .o_rearm_groups(rearm_groups),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp),
      .i_post_mask  ('0),
      .o_irq_set    (irq_set),
      .o_time       (now),
      .o_quiet      (quiet)
  );

  // ===========================================================================
  // Pick keys, as the specification orders them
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
  key_t [NC-1:0] key_3r;
  logic [NC-1:0] cand;
  logic [NC-1:0] cand_r;
  logic [NC-1:0] parked;
  logic          rst_r;
  logic [   2:0] rst_count_r;
  logic [NC-1:0] doomed_1r;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      logic [GROUP_W-1:0] g;
      g               = u_sched.group_r[c];
      key[c].armed    = u_sched.grp_armed[g];
      key[c].deadline = u_sched.grp_abs[g];
      key[c].period   = u_sched.grp_class[g];
      key[c].prio     = u_sched.grp_prio[g];
      cand[c]         = (u_sched.u_ctx.state_v[c] == CS_READY) && !sched.park[c] && !doomed_1r[c];
      parked[c]       = sched.park[c];
    end
  end

  // Picks lag the keys by three cycles and the READY vector by one. A context
  // leaves the choices the cycle after its group's abort request is accepted
  // or a CTX_GROUP write moves it into such a group.
  always_ff @(posedge i_clk) begin
    init_done_r <= 1'b1;
    rst_r       <= i_rst_n;
    key_1r      <= key;
    key_2r      <= key_1r;
    key_3r      <= key_2r;
    cand_r      <= cand;
    doomed_1r   <= u_sched.doomed[NC-1:0];
    if (!i_rst_n) rst_count_r <= '0;
    else if (rst_count_r != 3'd4) rst_count_r <= rst_count_r + 1'b1;
  end

  // ===========================================================================
  // Abort service time
  // ===========================================================================

  logic [NC-1:0][6:0] wait_r;
  logic [NC-1:0]      in_service_r;
  logic [   5:0]      kill_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r       <= '0;
      in_service_r <= '0;
      kill_len_r   <= '0;
    end else begin
      for (int g = 0; g < NC; g++) begin
        if (u_sched.abort_restart.valid && u_sched.abort_restart.groups[g]) begin
          in_service_r[g] <= 1'b0;
          wait_r[g]       <= '0;
        end else if (u_sched.accepted[g]) begin
          in_service_r[g] <= 1'b1;
          wait_r[g]       <= 7'd1;
        end else if (in_service_r[g] && wait_r[g] != '1) begin
          wait_r[g] <= wait_r[g] + 1'b1;
        end
      end
      if (!kill.valid) kill_len_r <= '0;
      else if (kill_len_r != '1) kill_len_r <= kill_len_r + 1'b1;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == init_done_r);

    // the controller runs a READY context only when none is running
    if (i_run_valid) begin
      assume (sched.ready[CTX_W'(i_run_ctx)]);
      assume (u_sched.running == '0);
    end

    // every unit acknowledges a kill within ACK_MAX cycles and holds it
    if (kill.valid && kill_len_r >= 6'(ACK_MAX)) assume (&i_kill_ack);
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  logic [CTX_W-1:0] pick1;
  logic [CTX_W-1:0] pick2;

  assign pick1 = sched.pick1_ctx;
  assign pick2 = sched.pick2_ctx;

  always_comb begin
    if (i_rst_n && rst_count_r == 3'd4) begin
      // a pick is made whenever a context was READY and is not parked now,
      // and only of a context that was READY
      p_pick_some : assert ((sched.pick1_valid || sched.pick2_valid) == ((cand_r & ~parked) != '0));
      p_pick_ready : assert (!sched.pick1_valid || (32'(pick1) < NC && cand_r[pick1[0]]));
      p_pick_second :
      assert ((!sched.pick2_valid || cand_r == '1) && !(cand_r == '1 && parked == '0 && !sched.pick2_valid));

      // earliest deadline, then period class, then priority, then number
      p_pick_order :
      assert (!(sched.pick1_valid && cand_r == '1) || (ranks_ahead(
          key_3r[0], key_3r[1], 1'b1
      ) == !pick1[0]));

      // a choice that the controller can take never names the context that
      // is running, so a yield never names the yielding context
      p_pick_other :
      assert (!(sched.pick1_valid && sched.ready[pick1] && u_sched.running[pick1]) &&
              !(sched.pick2_valid && sched.ready[pick2] && u_sched.running[pick2]));
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_ctx
    always_comb begin
      // a parked context is never named
      if (i_rst_n && rst_count_r == 3'd4) begin
        p_parked :
        assert (!(parked[c] && sched.pick1_valid && pick1 == CTX_W'(c)) &&
                          !(parked[c] && sched.pick2_valid && pick2 == CTX_W'(c)));
      end

      // an accepted abort restarts its group within the bound
      if (i_rst_n) begin
        p_abort_bound : assert (wait_r[c] <= 7'(ABORT_MAX));
      end
    end
  end
`endif

  // ===========================================================================
  // Concurrent repeats for simulation
  // ===========================================================================

`ifndef FORMAL
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // environment, checked on the testbench
  m_run_ready :
  assume property (i_run_valid |-> sched.ready[CTX_W'(i_run_ctx)] && u_sched.running == '0);
  m_kill_ack :
  assume property (kill.valid && kill_len_r >= 6'(ACK_MAX) |-> &i_kill_ack);

  logic [CTX_W-1:0] pick1;
  logic [CTX_W-1:0] pick2;

  assign pick1 = sched.pick1_ctx;
  assign pick2 = sched.pick2_ctx;

  s_pick_some :
  assert property (rst_count_r == 3'd4 ##0 (cand != '0) |=> (cand_r & ~parked) == '0 || sched.pick1_valid ||
                                                            sched.pick2_valid);
  s_pick_none :
  assert property (rst_count_r == 3'd4 ##0 (cand == '0) |=> !sched.pick1_valid && !sched.pick2_valid);
  s_pick_ready :
  assert property (sched.pick1_valid |-> 32'(pick1) < NC && (pick1[0] ? $past(
      cand[1]
  ) : $past(
      cand[0]
  )));
  s_pick_second :
  assert property (rst_count_r == 3'd4 ##1 sched.pick2_valid |-> $past(cand == '1));
  s_pick_both :
  assert property (rst_count_r == 3'd4 ##0 cand == '1 |=> parked != '0 || sched.pick2_valid);
  s_pick_order :
  assert property (rst_count_r == 3'd4 && sched.pick1_valid && $past(
      cand
  ) == '1 |-> (ranks_ahead(
      $past(key[0], 3), $past(key[1], 3), 1'b1
  ) == !pick1[0]));

  s_pick_other :
  assert property (!(sched.pick1_valid && sched.ready[pick1] && u_sched.running[pick1]) &&
                   !(sched.pick2_valid && sched.ready[pick2] && u_sched.running[pick2]));

  for (genvar c = 0; c < NC; c++) begin : g_ctx
    s_parked :
    assert property (parked[c] |-> !(sched.pick1_valid && pick1 == CTX_W'(c)) &&
                                   !(sched.pick2_valid && pick2 == CTX_W'(c)));
    s_abort_bound :
    assert property (u_sched.accepted[c] |->
                     ##[1:ABORT_MAX] (u_sched.abort_restart.valid && u_sched.abort_restart.groups[c]));
    // a yielding context is READY the next cycle and named two cycles on,
    // or another context is
    s_yield_pick :
    assert property (i_leave_valid && i_leave_kind == 3'(LV_YIELD) && i_leave_ctx == 1'(c) && !i_reg_valid &&
                     u_sched.u_ctx.state_v[c] == CS_RUNNING && !parked[c] && !u_sched.halt_pend_r[c] &&
                     !u_sched.step_r[c] |=>
                     (u_sched.u_ctx.state_v[c] == CS_READY and
                      (cand[c] |=> sched.pick1_valid || sched.pick2_valid || parked[c])));
  end
`endif

endmodule
