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

  localparam int unsigned STAGES = 1 + CORDIC_ITER / 2 + 2;
  localparam int unsigned PROD_W = CORDIC_W + 16;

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

  // Iterations i and i + 1 of one stage. The operands of the second are
  // written out in terms of the stage inputs, with a carry from the bits that
  // the shifts drop, so both of its outcomes are summed while the sign of the
  // first iteration's y resolves. Two chained adders missed the clock.
  function automatic vec_t iterate_pair(input vec_t v, input int unsigned i);
    int unsigned j;
    logic p1;
    logic s2;
    logic [CORDIC_W-1:0] low;
    logic signed [CORDIC_W-1:0] xi;
    logic signed [CORDIC_W-1:0] yi;
    logic signed [CORDIC_W-1:0] xj;
    logic signed [CORDIC_W-1:0] yj;
    logic signed [CORDIC_W-1:0] xij;
    logic signed [CORDIC_W-1:0] yij;
    logic signed [CORDIC_W-1:0] y1;
    logic signed [CORDIC_W-1:0] cx;
    logic signed [CORDIC_W-1:0] cy;
    logic signed [ANGLE_W-1:0] z1;
    vec_t pos;
    vec_t neg;

    j   = i + 1;
    p1  = !v.y[CORDIC_W-1];
    low = (CORDIC_W'(1) << j) - CORDIC_W'(1);
    xi  = v.x >>> i;
    yi  = v.y >>> i;
    xj  = v.x >>> j;
    yj  = v.y >>> j;
    xij = v.x >>> (i + j);
    yij = v.y >>> (i + j);

    // First iteration y, for the second iteration's direction
    y1  = p1 ? v.y - xi : v.y + xi;
    s2  = !y1[CORDIC_W-1];

    // Both outcomes of the second iteration
    if (p1) begin
      cy    = ((v.y & low) < (xi & low)) ? -CORDIC_W'(1) : '0;
      cx    = (((v.x & low) + (yi & low)) > low) ? CORDIC_W'(1) : '0;
      pos.x = v.x + yi + yj - xij + cy;
      neg.x = v.x + yi - yj + xij - cy;
      pos.y = v.y - xi - xj - yij - cx;
      neg.y = v.y - xi + xj + yij + cx;
      z1    = v.z + $signed(ALPHA[i]);
    end else begin
      cy    = (((v.y & low) + (xi & low)) > low) ? CORDIC_W'(1) : '0;
      cx    = ((v.x & low) < (yi & low)) ? -CORDIC_W'(1) : '0;
      pos.x = v.x - yi + yj + xij + cy;
      neg.x = v.x - yi - yj - xij - cy;
      pos.y = v.y + xi - xj + yij - cx;
      neg.y = v.y + xi + xj - yij + cx;
      z1    = v.z - $signed(ALPHA[i]);
    end
    pos.z = z1 + $signed(ALPHA[j]);
    neg.z = z1 - $signed(ALPHA[j]);

    return s2 ? pos : neg;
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
  // Stage 1: turn into the right half plane
  // ===========================================================================

  vbeat_t vec_r  [CORDIC_ITER/2+1];
  vbeat_t turned;

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      logic signed [CORDIC_W-1:0] x;
      logic signed [CORDIC_W-1:0] y;
      x = CORDIC_W'(i_data[m].re) <<< CORDIC_GUARD;
      y = CORDIC_W'(i_data[m].im) <<< CORDIC_GUARD;
      turned[m].x = x;
      turned[m].y = y;
      turned[m].z = '0;
      if (x < 0 && y >= 0) begin
        turned[m].x = y;
        turned[m].y = -x;
        turned[m].z = ANGLE_W'(1) <<< (ANGLE_FRAC - 1);
      end else if (x < 0) begin
        turned[m].x = -y;
        turned[m].y = x;
        turned[m].z = -(ANGLE_W'(1) <<< (ANGLE_FRAC - 1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    vec_r[0] <= turned;
  end

  // ===========================================================================
  // Stages 2 to 9: two iterations each
  // ===========================================================================

  for (genvar s = 0; s < CORDIC_ITER / 2; s++) begin : g_stage
    always_ff @(posedge i_clk) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        vec_r[s+1][m] <= iterate_pair(vec_r[s][m], 2 * s);
      end
    end
  end

  // ===========================================================================
  // Stage 10: gain compensation product
  // ===========================================================================

  logic signed [NUM_LANE-1:0][ PROD_W-1:0] mag_prod_r;
  logic signed [NUM_LANE-1:0][ANGLE_W-1:0] angle_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      mag_prod_r[m] <= vec_r[CORDIC_ITER/2][m].x * $signed({1'b0, CORDIC_KINV});
      angle_r[m]    <= vec_r[CORDIC_ITER/2][m].z;
    end
  end

  // ===========================================================================
  // Stage 11: round and saturate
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
