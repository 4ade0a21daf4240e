// =============================================================================
// ak_sched_cpl.sv : completion arbiter and epoch filter
// =============================================================================

module ak_sched_cpl
  import ak_pkg::*;
  import ak_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Units
    input  logic [NUM_UNIT-1:0] i_cpl_valid,
    input  cpl_t [NUM_UNIT-1:0] i_cpl,
    output logic [NUM_UNIT-1:0] o_cpl_ready,

    // Epoch of every group, and the group whose epoch advances this cycle
    input logic       [NUM_GROUP-1:0][EPOCH_W-1:0] i_epoch,
    input group_set_t                              i_abort_first,

    // Accepted record of the current epoch, this cycle
    output logic o_take_valid,
    output cpl_t o_take,

    // Forwarded record, one cycle later
    output logic       o_cpl_valid,
    output cpl_t       o_cpl,
    output abort_req_t o_bounds
);

  logic [NUM_UNIT-1:0] grant;
  cpl_t                sel;
  logic                sel_valid;
  logic                current;

  // ===========================================================================
  // Fixed priority, lower unit first
  // ===========================================================================

  always_comb begin
    grant     = '0;
    sel       = i_cpl[0];
    sel_valid = 1'b0;
    for (int u = NUM_UNIT - 1; u >= 0; u--) begin
      if (i_cpl_valid[u]) begin
        grant     = '0;
        grant[u]  = 1'b1;
        sel       = i_cpl[u];
        sel_valid = 1'b1;
      end
    end
  end

  // No ready during reset, so nothing is taken then
  assign o_cpl_ready = i_rst_n ? grant : '0;

  // ===========================================================================
  // Epoch filter
  // ===========================================================================

  // A record whose group starts an abort in this cycle is of the old epoch too.
  assign current = (sel.epoch == i_epoch[sel.group]) &&
                   !(i_abort_first.valid && i_abort_first.groups[sel.group]);

  assign o_take_valid = i_rst_n && sel_valid && current;
  assign o_take = sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cpl_valid <= 1'b0;
      o_cpl       <= '0;
      o_bounds    <= '0;
    end else begin
      o_cpl_valid    <= o_take_valid;
      o_cpl          <= sel;
      o_bounds.valid <= o_take_valid && (sel.status == CST_BOUNDS);
      o_bounds.group <= sel.group;
      o_bounds.epoch <= sel.epoch;
      o_bounds.cause <= AC_BOUNDS;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_cpl_ready));
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cpl_ready & ~i_cpl_valid) == '0);
  // Sampled i_rst_n keeps the start edge out of a one-cycle reset, which
  // disable iff misses when the reset is driven at the clock edge
  for (genvar gu = 0; gu < NUM_UNIT; gu++) begin : g_hold
    a_cpl_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_cpl_valid[gu] && !o_cpl_ready[gu] |=> i_cpl_valid[gu] && $stable(
        i_cpl[gu]
    ));
  end
`endif

endmodule
