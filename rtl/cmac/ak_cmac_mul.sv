// =============================================================================
// ak_cmac_mul.sv : four-lane complex product stages
// =============================================================================

module ak_cmac_mul
  import ak_pkg::*;
  import ak_cmac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Operand beat
    input beat_t  i_beat,
    input cbeat_t i_a,
    input cbeat_t i_b,

    // Real products of each lane
    output beat_t                    o_beat,
    output logic signed [PROD_W-1:0] o_prod_rr[NUM_LANE],
    output logic signed [PROD_W-1:0] o_prod_ii[NUM_LANE],
    output logic signed [PROD_W-1:0] o_prod_ri[NUM_LANE],
    output logic signed [PROD_W-1:0] o_prod_ir[NUM_LANE],
    output logic                     o_busy
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // A 16 x 16 product is taken as four 8 x 8 byte products. The next stage
  // sums the two cross products, and the one after adds them, shifted by a
  // byte, to the high and low products set side by side.
  localparam int unsigned BYTE_W = SAMPLE_W / 2;
  localparam int unsigned CROSS_W = SAMPLE_W + 1;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] high;
    logic signed [SAMPLE_W-1:0] cross_a;
    logic signed [SAMPLE_W-1:0] cross_b;
    logic [SAMPLE_W-1:0]        low;
  } part_t;

  typedef struct packed {
    logic [PROD_W-1:0]         outer;
    logic signed [CROSS_W-1:0] middle;
  } cross_t;

  function automatic part_t split_product(input logic signed [SAMPLE_W-1:0] a,
                                          input logic signed [SAMPLE_W-1:0] b);
    part_t part;
    part.high    = $signed(a[SAMPLE_W-1:BYTE_W]) * $signed(b[SAMPLE_W-1:BYTE_W]);
    part.cross_a = $signed(a[SAMPLE_W-1:BYTE_W]) * $signed({1'b0, b[BYTE_W-1:0]});
    part.cross_b = $signed({1'b0, a[BYTE_W-1:0]}) * $signed(b[SAMPLE_W-1:BYTE_W]);
    part.low     = a[BYTE_W-1:0] * b[BYTE_W-1:0];
    return part;
  endfunction

  function automatic cross_t sum_cross(input part_t part);
    cross_t sum;
    sum.outer  = {part.high, part.low};
    sum.middle = CROSS_W'(part.cross_a) + CROSS_W'(part.cross_b);
    return sum;
  endfunction

  function automatic logic signed [PROD_W-1:0] join_product(input cross_t sum);
    return sum.outer + (PROD_W'(sum.middle) <<< BYTE_W);
  endfunction

  // ===========================================================================
  // Partial products
  // ===========================================================================

  beat_t p3_r;
  part_t part_rr_r[NUM_LANE];
  part_t part_ii_r[NUM_LANE];
  part_t part_ri_r[NUM_LANE];
  part_t part_ir_r[NUM_LANE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p3_r.valid <= 1'b0;
    end else begin
      p3_r <= i_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat.valid) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        part_rr_r[m] <= split_product(i_a[m].re, i_b[m].re);
        part_ii_r[m] <= split_product(i_a[m].im, i_b[m].im);
        part_ri_r[m] <= split_product(i_a[m].re, i_b[m].im);
        part_ir_r[m] <= split_product(i_a[m].im, i_b[m].re);
      end
    end
  end

  // ===========================================================================
  // Cross sums
  // ===========================================================================

  beat_t cross_beat_r;
  cross_t cross_rr_r[NUM_LANE];
  cross_t cross_ii_r[NUM_LANE];
  cross_t cross_ri_r[NUM_LANE];
  cross_t cross_ir_r[NUM_LANE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cross_beat_r.valid <= 1'b0;
    end else begin
      cross_beat_r <= p3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p3_r.valid) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        cross_rr_r[m] <= sum_cross(part_rr_r[m]);
        cross_ii_r[m] <= sum_cross(part_ii_r[m]);
        cross_ri_r[m] <= sum_cross(part_ri_r[m]);
        cross_ir_r[m] <= sum_cross(part_ir_r[m]);
      end
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  beat_t                    prod_beat_r;
  logic signed [PROD_W-1:0] prod_rr_r   [NUM_LANE];
  logic signed [PROD_W-1:0] prod_ii_r   [NUM_LANE];
  logic signed [PROD_W-1:0] prod_ri_r   [NUM_LANE];
  logic signed [PROD_W-1:0] prod_ir_r   [NUM_LANE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prod_beat_r.valid <= 1'b0;
    end else begin
      prod_beat_r <= cross_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cross_beat_r.valid) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        prod_rr_r[m] <= join_product(cross_rr_r[m]);
        prod_ii_r[m] <= join_product(cross_ii_r[m]);
        prod_ri_r[m] <= join_product(cross_ri_r[m]);
        prod_ir_r[m] <= join_product(cross_ir_r[m]);
      end
    end
  end

  assign o_beat    = prod_beat_r;
  assign o_prod_rr = prod_rr_r;
  assign o_prod_ii = prod_ii_r;
  assign o_prod_ri = prod_ri_r;
  assign o_prod_ir = prod_ir_r;
  assign o_busy    = p3_r.valid || cross_beat_r.valid || prod_beat_r.valid;

endmodule
