// =============================================================================
// ak_calu_nco.sv : NCO phase, sine lookup and rotation
// =============================================================================

module ak_calu_nco
  import ak_pkg::*;
  import ak_calu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input logic               i_job_start,
    input logic [PHASE_W-1:0] i_freq,
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_flush,

    // Beat in
    input logic                  i_valid,
    input logic   [NUM_LANE-1:0] i_mask,
    input logic                  i_last,
    input cbeat_t                i_data,

    // Beat out
    output logic                    o_valid,
    output logic   [  NUM_LANE-1:0] o_mask,
    output cbeat_t                  o_data,
    output logic   [2*NUM_LANE-1:0] o_events,
    output logic   [   PHASE_W-1:0] o_end_phase,
    output logic                    o_busy
);

  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned SUM_W = PROD_W + 1;

  // ===========================================================================
  // Phase accumulator
  // ===========================================================================

  logic [PHASE_W-1:0] beat_phase_r;
  logic [PHASE_W-1:0] freq3_r;
  logic [PHASE_W-1:0] end_phase_r;
  logic [NUM_LANE-1:0][PHASE_W-1:0] offset;

  assign offset[0] = '0;
  assign offset[1] = i_freq;
  assign offset[2] = i_freq << 1;
  assign offset[3] = freq3_r;

  // Phase step after the last element of a beat, by its element count
  logic [PHASE_W-1:0] last_step;

  always_comb begin
    case (i_mask)
      4'b0001: last_step = i_freq;
      4'b0011: last_step = i_freq << 1;
      4'b0111: last_step = freq3_r;
      default: last_step = i_freq << 2;
    endcase
  end

  // The end phase is summed in the cycle after the last beat, from the
  // registered phase and step, to keep the lane mask off the adder
  logic               end_pending_r;
  logic [PHASE_W-1:0] end_base_r;
  logic [PHASE_W-1:0] end_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_phase_r  <= '0;
      freq3_r       <= '0;
      end_phase_r   <= '0;
      end_pending_r <= 1'b0;
    end else begin
      freq3_r       <= i_freq + (i_freq << 1);
      end_pending_r <= 1'b0;
      if (end_pending_r) begin
        end_phase_r <= end_base_r + end_step_r;
      end
      if (i_job_start) begin
        beat_phase_r <= i_phase;
        end_phase_r  <= i_phase;
      end else if (i_valid) begin
        beat_phase_r  <= beat_phase_r + (i_freq << 2);
        end_pending_r <= i_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_last) begin
      end_base_r <= beat_phase_r;
      end_step_r <= last_step;
    end
  end

  assign o_end_phase = end_phase_r;

  // ===========================================================================
  // Stage 1: lane phases
  // ===========================================================================

  logic   [         7:0]               valid_r;
  logic   [         7:0][NUM_LANE-1:0] mask_r;
  cbeat_t                              x1_r;
  cbeat_t                              x2_r;
  cbeat_t                              x3_r;
  logic   [NUM_LANE-1:0][ PHASE_W-1:0] phase1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[6:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    mask_r <= {mask_r[6:0], i_mask};
    x1_r   <= i_data;
    x2_r   <= x1_r;
    x3_r   <= x2_r;
    for (int m = 0; m < NUM_LANE; m++) begin
      phase1_r[m] <= beat_phase_r + offset[m];
    end
  end

  // ===========================================================================
  // Stage 2: table lookup
  // ===========================================================================

  logic [NUM_LANE-1:0][SAMPLE_W-1:0] sine_a;
  logic [NUM_LANE-1:0][SAMPLE_W-1:0] sine_b;
  logic [NUM_LANE-1:0][SAMPLE_W-1:0] sine_a_r;
  logic [NUM_LANE-1:0][SAMPLE_W-1:0] sine_b_r;
  logic [NUM_LANE-1:0][         1:0] quadrant_r;

  for (genvar m = 0; m < NUM_LANE; m++) begin : g_table
    ak_calu_sine u_sine_a (
        .i_index(phase1_r[m][29:22]),
        .o_value(sine_a[m])
    );

    ak_calu_sine u_sine_b (
        .i_index(~phase1_r[m][29:22]),
        .o_value(sine_b[m])
    );
  end

  always_ff @(posedge i_clk) begin
    sine_a_r <= sine_a;
    sine_b_r <= sine_b;
    for (int m = 0; m < NUM_LANE; m++) begin
      quadrant_r[m] <= phase1_r[m][31:30];
    end
  end

  // ===========================================================================
  // Stage 3: quadrant
  // ===========================================================================

  logic signed [NUM_LANE-1:0][SAMPLE_W-1:0] sin_r;
  logic signed [NUM_LANE-1:0][SAMPLE_W-1:0] cos_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      case (quadrant_r[m])
        2'd0: begin
          sin_r[m] <= sine_a_r[m];
          cos_r[m] <= sine_b_r[m];
        end
        2'd1: begin
          sin_r[m] <= sine_b_r[m];
          cos_r[m] <= -sine_a_r[m];
        end
        2'd2: begin
          sin_r[m] <= -sine_a_r[m];
          cos_r[m] <= -sine_b_r[m];
        end
        default: begin
          sin_r[m] <= -sine_b_r[m];
          cos_r[m] <= sine_a_r[m];
        end
      endcase
    end
  end

  // ===========================================================================
  // Stages 4 to 6: products from byte products, over three stages
  // ===========================================================================

  part_t [NUM_LANE-1:0] re_cos_part_r;
  part_t [NUM_LANE-1:0] im_sin_part_r;
  part_t [NUM_LANE-1:0] re_sin_part_r;
  part_t [NUM_LANE-1:0] im_cos_part_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      re_cos_part_r[m] <= split_product(WIDE_W'(x3_r[m].re), WIDE_W'($signed(cos_r[m])));
      im_sin_part_r[m] <= split_product(WIDE_W'(x3_r[m].im), WIDE_W'($signed(sin_r[m])));
      re_sin_part_r[m] <= split_product(WIDE_W'(x3_r[m].re), WIDE_W'($signed(sin_r[m])));
      im_cos_part_r[m] <= split_product(WIDE_W'(x3_r[m].im), WIDE_W'($signed(cos_r[m])));
    end
  end

  middle_t [NUM_LANE-1:0] re_cos_middle_r;
  middle_t [NUM_LANE-1:0] im_sin_middle_r;
  middle_t [NUM_LANE-1:0] re_sin_middle_r;
  middle_t [NUM_LANE-1:0] im_cos_middle_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      re_cos_middle_r[m] <= sum_cross(re_cos_part_r[m]);
      im_sin_middle_r[m] <= sum_cross(im_sin_part_r[m]);
      re_sin_middle_r[m] <= sum_cross(re_sin_part_r[m]);
      im_cos_middle_r[m] <= sum_cross(im_cos_part_r[m]);
    end
  end

  logic signed [NUM_LANE-1:0][PROD_W-1:0] re_cos_r;
  logic signed [NUM_LANE-1:0][PROD_W-1:0] im_sin_r;
  logic signed [NUM_LANE-1:0][PROD_W-1:0] re_sin_r;
  logic signed [NUM_LANE-1:0][PROD_W-1:0] im_cos_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      re_cos_r[m] <= PROD_W'(join_product(re_cos_middle_r[m]));
      im_sin_r[m] <= PROD_W'(join_product(im_sin_middle_r[m]));
      re_sin_r[m] <= PROD_W'(join_product(re_sin_middle_r[m]));
      im_cos_r[m] <= PROD_W'(join_product(im_cos_middle_r[m]));
    end
  end

  // ===========================================================================
  // Stage 7: sums
  // ===========================================================================

  logic signed [NUM_LANE-1:0][SUM_W-1:0] sum_re_r;
  logic signed [NUM_LANE-1:0][SUM_W-1:0] sum_im_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      sum_re_r[m] <= SUM_W'($signed(re_cos_r[m])) - SUM_W'($signed(im_sin_r[m]));
      sum_im_r[m] <= SUM_W'($signed(re_sin_r[m])) + SUM_W'($signed(im_cos_r[m]));
    end
  end

  // ===========================================================================
  // Stage 8: round half up by 15 and saturate
  // ===========================================================================

  function automatic logic signed [SAMPLE_W-1:0] round15(input logic signed [SUM_W-1:0] value,
                                                         output logic clamped);
    logic signed [SUM_W-14:0] half;
    logic signed [SUM_W-15:0] rounded;
    half    = (SUM_W - 13)'(value >>> 14) + (SUM_W - 13)'(1);
    rounded = (SUM_W - 14)'(half >>> 1);
    clamped = rounded > 19'sd32767 || rounded < -19'sd32768;
    if (rounded > 19'sd32767) begin
      return 16'sh7fff;
    end else if (rounded < -19'sd32768) begin
      return -16'sh8000;
    end
    return SAMPLE_W'(rounded);
  endfunction

  cbeat_t                  out_nxt;
  logic   [2*NUM_LANE-1:0] clamp_nxt;
  cbeat_t                  out_r;
  logic   [2*NUM_LANE-1:0] events_r;

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      out_nxt[m].re = round15(sum_re_r[m], clamp_nxt[2*m]);
      out_nxt[m].im = round15(sum_im_r[m], clamp_nxt[2*m+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
    for (int m = 0; m < NUM_LANE; m++) begin
      events_r[2*m]   <= clamp_nxt[2*m] && mask_r[6][m];
      events_r[2*m+1] <= clamp_nxt[2*m+1] && mask_r[6][m];
    end
  end

  assign o_valid  = valid_r[7];
  assign o_mask   = mask_r[7];
  assign o_data   = out_r;
  assign o_events = valid_r[7] ? events_r : '0;
  assign o_busy   = (|valid_r) || end_pending_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_last_mask_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_mask inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

endmodule
