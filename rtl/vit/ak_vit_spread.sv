// =============================================================================
// ak_vit_spread.sv : spread check of restored path metrics
// =============================================================================

module ak_vit_spread
  import ak_pkg::*;
  import ak_vit_pkg::*;
(
    input logic i_clk,

    input  logic [PM_FLAT_W-1:0] i_pm,
    output logic                 o_bad
);

  localparam int unsigned PAIRS = NUM_STATE / 2;

  typedef logic signed [PM_W-1:0] delta_t;

  function automatic delta_t max2(input delta_t a, input delta_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic delta_t min2(input delta_t a, input delta_t b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Offsets from state 0, ordered in pairs
  // ===========================================================================

  logic   [NUM_STATE-1:0][PM_W-1:0] pm;
  delta_t [    PAIRS-1:0]           hi1_r;
  delta_t [    PAIRS-1:0]           lo1_r;

  assign pm = i_pm;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < PAIRS; q++) begin
      delta_t a;
      delta_t b;
      a = delta_t'(pm[2*q] - pm[0]);
      b = delta_t'(pm[2*q+1] - pm[0]);
      hi1_r[q] <= max2(a, b);
      lo1_r[q] <= min2(a, b);
    end
  end

  // ===========================================================================
  // Largest and smallest offset, two tree levels a stage
  // ===========================================================================

  delta_t [ PAIRS/4-1:0] hi2_r;
  delta_t [ PAIRS/4-1:0] lo2_r;
  delta_t [PAIRS/16-1:0] hi3_r;
  delta_t [PAIRS/16-1:0] lo3_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < PAIRS / 4; q++) begin
      hi2_r[q] <= max2(max2(hi1_r[4*q], hi1_r[4*q+1]), max2(hi1_r[4*q+2], hi1_r[4*q+3]));
      lo2_r[q] <= min2(min2(lo1_r[4*q], lo1_r[4*q+1]), min2(lo1_r[4*q+2], lo1_r[4*q+3]));
    end
    for (int q = 0; q < PAIRS / 16; q++) begin
      hi3_r[q] <= max2(max2(hi2_r[4*q], hi2_r[4*q+1]), max2(hi2_r[4*q+2], hi2_r[4*q+3]));
      lo3_r[q] <= min2(min2(lo2_r[4*q], lo2_r[4*q+1]), min2(lo2_r[4*q+2], lo2_r[4*q+3]));
    end
  end

  // ===========================================================================
  // Spread against the bound
  // ===========================================================================

  delta_t          hi;
  delta_t          lo;
  logic   [PM_W:0] range;
  logic            bad_r;

  assign hi    = max2(hi3_r[0], hi3_r[1]);
  assign lo    = min2(lo3_r[0], lo3_r[1]);
  assign range = {hi[PM_W-1], hi} - {lo[PM_W-1], lo};

  always_ff @(posedge i_clk) begin
    bad_r <= range > (PM_W + 1)'(RESTORE_SPREAD);
  end

  assign o_bad = bad_r;

endmodule
