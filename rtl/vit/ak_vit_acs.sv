// =============================================================================
// ak_vit_acs.sv : 64 add-compare-select units and path metrics
// =============================================================================

module ak_vit_acs
  import ak_pkg::*;
  import ak_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Generators, taken at job set-up
    input logic             i_cfg_load,
    input logic [GEN_W-1:0] i_g0,
    input logic [GEN_W-1:0] i_g1,

    // Start metrics
    input logic i_init,
    input logic i_equal,

    // Restored metrics, one beat of the state area at a time
    input logic              i_pm_load,
    input logic [       2:0] i_pm_beat,
    input logic [BEAT_W-1:0] i_pm_data,

    // One trellis step
    input logic                        i_step,
    input logic signed [3:0][BM_W-1:0] i_bm,

    // Metrics and decisions after the step
    output logic [PM_FLAT_W-1:0] o_pm,
    output logic                 o_row_valid,
    output logic [NUM_STATE-1:0] o_row
);

  // ===========================================================================
  // Branch labels
  // ===========================================================================

  // label_r[s][b] holds {c1, c0} of the branch from {s[4:0], b} into s
  logic [NUM_STATE-1:0][1:0][1:0] label_r;

  always_ff @(posedge i_clk) begin
    if (i_cfg_load) begin
      for (int s = 0; s < NUM_STATE; s++) begin
        for (int b = 0; b < 2; b++) begin
          label_r[s][b][0] <= ^({6'(s), 1'(b)} & i_g0);
          label_r[s][b][1] <= ^({6'(s), 1'(b)} & i_g1);
        end
      end
    end
  end

  // ===========================================================================
  // Add, compare, select
  // ===========================================================================

  logic [PM_FLAT_W-1:0]           pm_flat_r;
  logic [NUM_STATE-1:0][PM_W-1:0] pm_r;
  logic [NUM_STATE-1:0][PM_W-1:0] pm_step;
  logic [NUM_STATE-1:0]           decide;

  assign pm_r = pm_flat_r;

  always_comb begin
    for (int s = 0; s < NUM_STATE; s++) begin
      logic [PM_W-1:0] cand0;
      logic [PM_W-1:0] cand1;
      logic [PM_W-1:0] diff;
      cand0 = pm_r[{s[4:0], 1'b0}] + PM_W'(signed'(i_bm[label_r[s][0]]));
      cand1 = pm_r[{s[4:0], 1'b1}] + PM_W'(signed'(i_bm[label_r[s][1]]));
      diff = cand1 - cand0;
      decide[s] = (diff != '0) && !diff[PM_W-1];
      pm_step[s] = decide[s] ? cand1 : cand0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic row_valid_r;
  logic [NUM_STATE-1:0] row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else begin
      row_valid_r <= i_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_init) begin
      for (int s = 0; s < NUM_STATE; s++) begin
        pm_flat_r[PM_W*s+:PM_W] <= (i_equal || s == 0) ? '0 : PM_PENALTY;
      end
    end else if (i_pm_load) begin
      pm_flat_r[BEAT_W*i_pm_beat+:BEAT_W] <= i_pm_data;
    end else if (i_step) begin
      pm_flat_r <= pm_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      row_r <= decide;
    end
  end

  assign o_pm        = pm_flat_r;
  assign o_row_valid = row_valid_r;
  assign o_row       = row_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Spread bound: every metric lies within SPREAD_MAX of state 0
  logic spread_ok;

  always_comb begin
    spread_ok = 1'b1;
    for (int s = 1; s < NUM_STATE; s++) begin
      logic signed [PM_W-1:0] delta;
      delta = signed'(pm_r[s] - pm_r[0]);
      if (delta > signed'(PM_W'(SPREAD_MAX)) || delta < -signed'(PM_W'(SPREAD_MAX))) begin
        spread_ok = 1'b0;
      end
    end
  end

  a_spread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_valid_r |-> spread_ok);

endmodule
