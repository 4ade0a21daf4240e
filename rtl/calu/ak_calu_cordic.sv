// =============================================================================
// ak_calu_cordic.sv : CORDIC vectoring, magnitude and angle
// =============================================================================

module ak_calu_cordic
  import ak_pkg::*;
  import ak_calu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Beat in
    input logic                  i_valid,
    input logic   [NUM_LANE-1:0] i_mask,
    input cbeat_t                i_data,

    // Beat out: magnitude in I, angle in Q
    output logic                  o_valid,
    output logic   [NUM_LANE-1:0] o_mask,
    output cbeat_t                o_data,
    output logic   [NUM_LANE-1:0] o_events,
    output logic                  o_busy
);

  localparam int unsigned STAGES = 2 + CORDIC_ITER + 3;
  localparam int unsigned PROD_W = CORDIC_W + 16;
  localparam int unsigned MAG_PART_W = CORDIC_W + 8;
  localparam int unsigned HALF_W = PROD_W / 2;

  // Iteration angles round(2^21 atan(2^-i) / pi)
  localparam logic [ANGLE_W-1:0] ALPHA[CORDIC_ITER] = '{
      24'd524288,
      24'd309505,
      24'd163534,
      24'd83012,
      24'd41667,
      24'd20854,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81,
      24'd41,
      24'd20
  };

  typedef struct packed {
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic signed [ANGLE_W-1:0]  z;
  } vec_t;

  typedef vec_t [NUM_LANE-1:0] vbeat_t;

  // One iteration. Both directions are summed and the sign of y selects,
  // so the sign does not sit in front of the adders.
  function automatic vec_t iterate(input vec_t v, input int unsigned i);
    logic signed [CORDIC_W-1:0] xi;
    logic signed [CORDIC_W-1:0] yi;
    vec_t down;
    vec_t up;
    xi     = v.x >>> i;
    yi     = v.y >>> i;
    down.x = v.x + yi;
    down.y = v.y - xi;
    down.z = v.z + $signed(ALPHA[i]);
    up.x   = v.x - yi;
    up.y   = v.y + xi;
    up.z   = v.z - $signed(ALPHA[i]);
    return v.y[CORDIC_W-1] ? up : down;
  endfunction

  // ===========================================================================
  // Valid and mask chain
  // ===========================================================================

  logic [STAGES-1:0]               valid_r;
  logic [STAGES-1:0][NUM_LANE-1:0] mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    mask_r <= {mask_r[STAGES-2:0], i_mask};
  end

  // ===========================================================================
  // Stages 1 and 2: turn into the right half plane
  // ===========================================================================

  // The negated inputs get a stage of their own, ahead of the select
  typedef struct packed {
    logic signed [SAMPLE_W:0] x;
    logic signed [SAMPLE_W:0] y;
    logic signed [SAMPLE_W:0] neg_x;
    logic signed [SAMPLE_W:0] neg_y;
  } turn_t;

  turn_t  [NUM_LANE-1:0] turn_r;
  vbeat_t                vec_r  [CORDIC_ITER+1];
  vbeat_t                turned;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      turn_r[m].x     <= (SAMPLE_W + 1)'(i_data[m].re);
      turn_r[m].y     <= (SAMPLE_W + 1)'(i_data[m].im);
      turn_r[m].neg_x <= -(SAMPLE_W + 1)'(i_data[m].re);
      turn_r[m].neg_y <= -(SAMPLE_W + 1)'(i_data[m].im);
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      turned[m].x = CORDIC_W'(turn_r[m].x) <<< CORDIC_GUARD;
      turned[m].y = CORDIC_W'(turn_r[m].y) <<< CORDIC_GUARD;
      turned[m].z = '0;
      if (turn_r[m].x < 0 && turn_r[m].y >= 0) begin
        turned[m].x = CORDIC_W'(turn_r[m].y) <<< CORDIC_GUARD;
        turned[m].y = CORDIC_W'(turn_r[m].neg_x) <<< CORDIC_GUARD;
        turned[m].z = ANGLE_W'(1) <<< (ANGLE_FRAC - 1);
      end else if (turn_r[m].x < 0) begin
        turned[m].x = CORDIC_W'(turn_r[m].neg_y) <<< CORDIC_GUARD;
        turned[m].y = CORDIC_W'(turn_r[m].x) <<< CORDIC_GUARD;
        turned[m].z = -(ANGLE_W'(1) <<< (ANGLE_FRAC - 1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    vec_r[0] <= turned;
  end

  // ===========================================================================
  // Stages 3 to 18: one iteration each
  // ===========================================================================

  for (genvar s = 0; s < CORDIC_ITER; s++) begin : g_stage
    always_ff @(posedge i_clk) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        vec_r[s+1][m] <= iterate(vec_r[s][m], s);
      end
    end
  end

  // ===========================================================================
  // Stages 19 and 20: gain compensation product
  // ===========================================================================

  // The constant is taken in two bytes, and the halves are summed with a
  // carry select, to keep each carry chain within a stage
  logic signed [NUM_LANE-1:0][MAG_PART_W-1:0] mag_hi_r;
  logic signed [NUM_LANE-1:0][MAG_PART_W-1:0] mag_lo_r;
  logic signed [NUM_LANE-1:0][ANGLE_W-1:0] angle_part_r;
  logic signed [NUM_LANE-1:0][PROD_W-1:0] mag_prod_r;
  logic signed [NUM_LANE-1:0][ANGLE_W-1:0] angle_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      mag_hi_r[m]     <= vec_r[CORDIC_ITER][m].x * $signed({1'b0, CORDIC_KINV[15:8]});
      mag_lo_r[m]     <= vec_r[CORDIC_ITER][m].x * $signed({1'b0, CORDIC_KINV[7:0]});
      angle_part_r[m] <= vec_r[CORDIC_ITER][m].z;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      logic signed [PROD_W-1:0] hi;
      logic signed [PROD_W-1:0] lo;
      logic [HALF_W:0] low;
      logic [PROD_W-HALF_W-1:0] high_plain;
      logic [PROD_W-HALF_W-1:0] high_carry;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PROD_W-HALF_W:0] high_both;
      /* verilator lint_on UNUSEDSIGNAL */
      hi         = PROD_W'($signed(mag_hi_r[m])) <<< 8;
      lo         = PROD_W'($signed(mag_lo_r[m]));
      low        = {1'b0, hi[HALF_W-1:0]} + {1'b0, lo[HALF_W-1:0]};
      high_plain = hi[PROD_W-1:HALF_W] + lo[PROD_W-1:HALF_W];
      // The carry enters as a low bit of both operands, so that synthesis
      // does not build this sum on top of the plain one
      high_both  = {hi[PROD_W-1:HALF_W], 1'b1} + {lo[PROD_W-1:HALF_W], 1'b1};
      high_carry = high_both[PROD_W-HALF_W:1];
      mag_prod_r[m] <= {low[HALF_W] ? high_carry : high_plain, low[HALF_W-1:0]};
      angle_r[m]    <= angle_part_r[m];
    end
  end

  // ===========================================================================
  // Stage 21: round and saturate
  // ===========================================================================

  // Magnitude rnd(x * KINV, 23) and angle rnd(z, 6), each as a shift by one
  // less, an increment and a final halving.
  cbeat_t                out_nxt;
  logic   [NUM_LANE-1:0] clamp_nxt;

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      logic signed [PROD_W-22:0] mag_half;
      logic signed [ANGLE_W-5:0] angle_half;
      logic signed [PROD_W-23:0] mag;
      mag_half      = (PROD_W - 21)'($signed(mag_prod_r[m]) >>> 22) + (PROD_W - 21)'(1);
      mag           = (PROD_W - 22)'(mag_half >>> 1);
      angle_half    = (ANGLE_W - 4)'($signed(angle_r[m]) >>> 5) + (ANGLE_W - 4)'(1);
      clamp_nxt[m]  = mag > (PROD_W - 22)'(32767);
      out_nxt[m].re = clamp_nxt[m] ? 16'sh7fff : SAMPLE_W'(mag);
      out_nxt[m].im = SAMPLE_W'(angle_half >>> 1);
    end
  end

  cbeat_t                out_r;
  logic   [NUM_LANE-1:0] events_r;

  always_ff @(posedge i_clk) begin
    out_r    <= out_nxt;
    events_r <= clamp_nxt & mask_r[STAGES-2];
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_mask   = mask_r[STAGES-1];
  assign o_data   = out_r;
  assign o_events = valid_r[STAGES-1] ? events_r : '0;
  assign o_busy   = |valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_magnitude_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[STAGES-2] |-> !mag_prod_r[0][PROD_W-1]);

endmodule
