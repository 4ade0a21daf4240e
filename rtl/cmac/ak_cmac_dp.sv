// =============================================================================
// ak_cmac_dp.sv : complex MAC cluster datapath and output queue
// =============================================================================

module ak_cmac_dp
  import ak_pkg::*;
  import ak_cmac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input pass_cfg_t i_cfg,
    input logic      i_flush,
    input logic      i_job_start,
    input logic      i_pass_start,

    // Read beat
    input logic         i_take,
    input beat_t        i_take_beat,
    input cbeat_t       i_rd_a,
    input cbeat_t       i_rd_b,
    input logic   [7:0] i_beat_index,

    // Output queue
    output logic      o_oq_valid,
    output oq_entry_t o_oq_head,
    input  logic      i_oq_pop,
    output logic      o_oq_empty,

    // Status
    output logic                  o_busy,
    output logic                  o_mat_busy,
    output logic   [SAMPLE_W-2:0] o_scan_or,
    output logic   [SAMPLE_W-2:0] o_out_or,
    output logic   [SATCNT_W-1:0] o_sat_count,
    output logic                  o_sat_any,
    output cword_t                o_dot
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [SAMPLE_W-2:0] magnitude(input logic [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-2:0] ^ {(SAMPLE_W - 1) {value[SAMPLE_W-1]}};
  endfunction

  // ===========================================================================
  // Pass kind flags
  // ===========================================================================

  logic kind_fft;
  logic kind_sum;
  logic kind_mat;
  logic kind_vsum;
  logic kind_pair;
  logic level_one;
  logic level_two;

  assign kind_fft  = i_cfg.kind == PK_FFT;
  assign kind_sum  = (i_cfg.kind == PK_DOT) || (i_cfg.kind == PK_CORR);
  assign kind_mat  = i_cfg.kind == PK_MAT;
  assign kind_vsum = i_cfg.kind == PK_VSUM;
  assign kind_pair = kind_sum || (i_cfg.kind == PK_VMUL) || kind_vsum;

  // Butterfly levels in use: a pair sum stops after the first
  assign level_one = kind_fft || kind_sum || kind_vsum;
  assign level_two = kind_fft || kind_sum || (kind_vsum && i_cfg.quad);

  // ===========================================================================
  // Side captures: headroom scan and matrix rows
  // ===========================================================================

  logic   [SAMPLE_W-2:0] scan_or_r;
  logic   [SAMPLE_W-2:0] scan_beat;
  cbeat_t [NUM_LANE-1:0] matrix_r;

  always_comb begin
    scan_beat = '0;
    for (int m = 0; m < NUM_LANE; m++) begin
      if (i_take_beat.mask[m]) begin
        scan_beat = scan_beat | magnitude(i_rd_a[m].re) | magnitude(i_rd_a[m].im);
      end
    end
  end

  // The job start is registered, so it can arrive with the first scan beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_or_r <= '0;
    end else if (i_job_start) begin
      scan_or_r <= (i_take && i_cfg.kind == PK_SCAN) ? scan_beat : '0;
    end else if (i_take && i_cfg.kind == PK_SCAN) begin
      scan_or_r <= scan_or_r | scan_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take && i_cfg.kind == PK_MLOAD) begin
      matrix_r[i_beat_index[1:0]] <= i_rd_b;
    end
  end

  assign o_scan_or = scan_or_r;

  // ===========================================================================
  // P1 capture, column expansion and twiddle index
  // ===========================================================================

  beat_t              p1_r;
  cbeat_t             p1_a_r;
  cbeat_t             p1_b_r;
  logic   [      1:0] p1_col_r;
  logic   [      1:0] mat_left_r;
  logic   [TWI_W-1:0] tw_e1_r;
  logic   [TWI_W-1:0] tw_e2_r;
  logic   [TWI_W-1:0] tw_e3_r;

  logic   [      7:0] tw_j;
  logic   [TWI_W-1:0] tw_e1;
  logic   [TWI_W-1:0] tw_e2;

  always_comb begin
    tw_j  = i_beat_index & 8'((9'd1 << (2 * i_cfg.stage)) - 9'd1);
    tw_e1 = {2'b00, tw_j} << (8 - 2 * i_cfg.stage);
    tw_e2 = {tw_e1[TWI_W-2:0], 1'b0};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p1_r.valid <= 1'b0;
      mat_left_r <= '0;
    end else if (i_take && i_take_beat.valid) begin
      p1_r       <= i_take_beat;
      p1_a_r     <= i_rd_a;
      p1_b_r     <= i_rd_b;
      p1_col_r   <= '0;
      mat_left_r <= kind_mat ? i_cfg.cols : 2'd0;
      tw_e1_r    <= tw_e1;
      tw_e2_r    <= tw_e2;
      tw_e3_r    <= tw_e1 + tw_e2;
    end else if (mat_left_r != 2'd0) begin
      p1_col_r   <= p1_col_r + 2'd1;
      mat_left_r <= mat_left_r - 2'd1;
    end else begin
      p1_r.valid <= 1'b0;
    end
  end

  assign o_mat_busy = mat_left_r != 2'd0;

  beat_t p1_beat;

  always_comb begin
    p1_beat = p1_r;
    if (kind_mat) begin
      p1_beat.clear = p1_col_r == 2'd0;
      p1_beat.emit  = p1_col_r == i_cfg.cols;
      p1_beat.push  = p1_col_r == i_cfg.cols;
    end
  end

  // ===========================================================================
  // P2 operand select and twiddle lookup
  // ===========================================================================

  logic [NUM_LANE-1:1][SAMPLE_W-1:0] tw_cos;
  logic [NUM_LANE-1:1][SAMPLE_W-1:0] tw_sin;
  logic [NUM_LANE-1:1][TWI_W-1:0]    tw_index;

  assign tw_index[1] = tw_e1_r;
  assign tw_index[2] = tw_e2_r;
  assign tw_index[3] = tw_e3_r;

  for (genvar m = 1; m < NUM_LANE; m++) begin : g_twiddle
    ak_cmac_twiddle u_twiddle (
        .i_index(tw_index[m][7:0]),
        .o_cos  (tw_cos[m]),
        .o_sin  (tw_sin[m])
    );
  end

  beat_t                      p2_r;
  cbeat_t                     p2_a_r;
  cbeat_t                     p2_b_r;

  cbeat_t                     op_a;
  cbeat_t                     op_b;

  // Lane sums take lanes 1 and 2 exchanged, so that the first butterfly
  // level adds lanes 0 and 1 in lane 0 and lanes 2 and 3 in lane 2
  cbeat_t                     aligned;
  logic   [NUM_LANE-1:0][1:0] sum_lane;

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      aligned[m].re = p1_a_r[m].re >>> i_cfg.align[m];
      aligned[m].im = p1_a_r[m].im >>> i_cfg.align[m];
      sum_lane[m]   = (m == 1 || m == 2) ? 2'(3 - m) : 2'(m);
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      op_a[m] = p1_a_r[m];
      op_b[m] = p1_b_r[m];
      if (kind_fft) begin
        if (m == 0) begin
          op_b[m] = '{re: TW_ONE, im: '0};
        end else begin
          // The index stays below 768, so the fourth quadrant is never used
          case (tw_index[m][9:8])
            2'd0:    op_b[m] = '{re: tw_cos[m], im: -tw_sin[m]};
            2'd1:    op_b[m] = '{re: -tw_sin[m], im: -tw_cos[m]};
            default: op_b[m] = '{re: -tw_cos[m], im: tw_sin[m]};
          endcase
          if (i_cfg.inverse) begin
            op_b[m].im = -op_b[m].im;
          end
        end
      end else if (kind_mat) begin
        op_a[m] = matrix_r[m][p1_col_r];
        op_b[m] = p1_a_r[p1_col_r];
      end else if (kind_vsum) begin
        op_a[m] = aligned[sum_lane[m]];
        op_b[m] = p1_b_r[sum_lane[m]];
        if (!p1_r.mask[sum_lane[m]]) begin
          op_a[m] = '0;
          op_b[m] = '0;
        end
      end else if (!p1_r.mask[m]) begin
        // The memory unit leaves masked lanes undefined
        op_a[m] = '0;
        op_b[m] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p2_r.valid <= 1'b0;
    end else begin
      p2_r <= p1_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_beat.valid) begin
      p2_a_r <= op_a;
      p2_b_r <= op_b;
    end
  end

  // ===========================================================================
  // P3 products
  // ===========================================================================

  beat_t                    prod_beat_r;
  logic signed [PROD_W-1:0] prod_rr_r   [NUM_LANE];
  logic signed [PROD_W-1:0] prod_ii_r   [NUM_LANE];
  logic signed [PROD_W-1:0] prod_ri_r   [NUM_LANE];
  logic signed [PROD_W-1:0] prod_ir_r   [NUM_LANE];
  logic                     mul_busy;

  ak_cmac_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_beat   (p2_r),
      .i_a      (p2_a_r),
      .i_b      (p2_b_r),
      .o_beat   (prod_beat_r),
      .o_prod_rr(prod_rr_r),
      .o_prod_ii(prod_ii_r),
      .o_prod_ri(prod_ri_r),
      .o_prod_ir(prod_ir_r),
      .o_busy   (mul_busy)
  );

  // ===========================================================================
  // P4 complex combine
  // ===========================================================================

  beat_t                    p4_r;
  logic signed [CPLX_W-1:0] z_re_r             [NUM_LANE];
  logic signed [CPLX_W-1:0] z_im_r             [NUM_LANE];

  logic                     conj_r;

  // The imaginary parts take copies of the butterfly flag captured with the
  // beats, which halves the load on each flag register. A copy with the
  // same input as bfly_r would be merged with it by synthesis.
  logic                     bfly_beat_r;
  logic                     bfly_second_beat_r;
  logic                     join_beat_r;

  // Lane 0 of each butterfly level always adds, with the other operand forced
  // to zero outside the butterfly kinds, so that no select can be moved in
  // front of its adder
  logic signed [CPLX_W-1:0] z_re_gated_r;
  logic signed [CPLX_W-1:0] z_im_gated_r;

  always_ff @(posedge i_clk) begin
    conj_r <= kind_pair && i_cfg.conj;
  end

  // Both sums are formed and the conjugate flag selects late, because it
  // fans out to every bit of the stage
  logic signed [CPLX_W-1:0] plain_re[NUM_LANE];
  logic signed [CPLX_W-1:0] plain_im[NUM_LANE];
  logic signed [CPLX_W-1:0] conj_re [NUM_LANE];
  logic signed [CPLX_W-1:0] conj_im [NUM_LANE];

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      plain_re[m] = CPLX_W'(prod_rr_r[m]) - CPLX_W'(prod_ii_r[m]);
      plain_im[m] = CPLX_W'(prod_ri_r[m]) + CPLX_W'(prod_ir_r[m]);
      conj_re[m]  = CPLX_W'(prod_rr_r[m]) + CPLX_W'(prod_ii_r[m]);
      conj_im[m]  = CPLX_W'(prod_ir_r[m]) - CPLX_W'(prod_ri_r[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p4_r.valid <= 1'b0;
    end else begin
      p4_r <= prod_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_beat_r.valid) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        z_re_r[m] <= conj_r ? conj_re[m] : plain_re[m];
        z_im_r[m] <= conj_r ? conj_im[m] : plain_im[m];
      end
      z_re_gated_r <= level_one ? (conj_r ? conj_re[2] : plain_re[2]) : '0;
      z_im_gated_r <= level_one ? (conj_r ? conj_im[2] : plain_im[2]) : '0;
      bfly_beat_r  <= level_one;
      join_beat_r  <= level_two;
    end
  end

  // ===========================================================================
  // P5 and P6 butterfly and lane sums
  // ===========================================================================

  // The pass flags are registered once for each stage that uses them, so
  // that no decode of the configuration sits in front of the wide selects.
  // The configuration is constant while a pass runs and changes several
  // cycles before its first beat reaches these stages.
  logic bfly_r;
  logic join_r;
  logic bfly_second_r;
  logic inverse_r;

  always_ff @(posedge i_clk) begin
    bfly_r        <= level_one;
    join_r        <= level_two;
    bfly_second_r <= join_r;
    inverse_r     <= i_cfg.inverse;
  end

  beat_t                    p5_r;
  logic signed [BFLY_W-2:0] u_re_r       [NUM_LANE];
  logic signed [BFLY_W-2:0] u_im_r       [NUM_LANE];
  logic signed [BFLY_W-2:0] u_re_gated_r;
  logic signed [BFLY_W-2:0] u_im_gated_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p5_r.valid <= 1'b0;
    end else begin
      p5_r <= p4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p4_r.valid) begin
      u_re_r[0]    <= (BFLY_W - 1)'(z_re_r[0]) + (BFLY_W - 1)'(z_re_gated_r);
      u_im_r[0]    <= (BFLY_W - 1)'(z_im_r[0]) + (BFLY_W - 1)'(z_im_gated_r);
      u_re_gated_r <= join_r ? (BFLY_W - 1)'(z_re_r[1]) + (BFLY_W - 1)'(z_re_r[3]) : '0;
      u_im_gated_r <= join_beat_r ? (BFLY_W - 1)'(z_im_r[1]) + (BFLY_W - 1)'(z_im_r[3]) : '0;
      if (bfly_r) begin
        u_re_r[1] <= (BFLY_W - 1)'(z_re_r[0]) - (BFLY_W - 1)'(z_re_r[2]);
        u_re_r[2] <= (BFLY_W - 1)'(z_re_r[1]) + (BFLY_W - 1)'(z_re_r[3]);
        u_re_r[3] <= (BFLY_W - 1)'(z_re_r[1]) - (BFLY_W - 1)'(z_re_r[3]);
      end else begin
        for (int m = 1; m < NUM_LANE; m++) begin
          u_re_r[m] <= (BFLY_W - 1)'(z_re_r[m]);
        end
      end
      if (bfly_beat_r) begin
        u_im_r[1] <= (BFLY_W - 1)'(z_im_r[0]) - (BFLY_W - 1)'(z_im_r[2]);
        u_im_r[2] <= (BFLY_W - 1)'(z_im_r[1]) + (BFLY_W - 1)'(z_im_r[3]);
        u_im_r[3] <= (BFLY_W - 1)'(z_im_r[1]) - (BFLY_W - 1)'(z_im_r[3]);
      end else begin
        for (int m = 1; m < NUM_LANE; m++) begin
          u_im_r[m] <= (BFLY_W - 1)'(z_im_r[m]);
        end
      end
      bfly_second_beat_r <= join_beat_r;
    end
  end

  // Lane order after the second level: y0, y1, y2, y3. The inverse exchanges
  // the two odd outputs.
  beat_t                    p6_r;
  logic signed [BFLY_W-1:0] v_re_r   [NUM_LANE];
  logic signed [BFLY_W-1:0] v_im_r   [NUM_LANE];

  logic signed [BFLY_W-1:0] odd_a_re;
  logic signed [BFLY_W-1:0] odd_a_im;
  logic signed [BFLY_W-1:0] odd_b_re;
  logic signed [BFLY_W-1:0] odd_b_im;

  always_comb begin
    odd_a_re = BFLY_W'(u_re_r[1]) + BFLY_W'(u_im_r[3]);
    odd_a_im = BFLY_W'(u_im_r[1]) - BFLY_W'(u_re_r[3]);
    odd_b_re = BFLY_W'(u_re_r[1]) - BFLY_W'(u_im_r[3]);
    odd_b_im = BFLY_W'(u_im_r[1]) + BFLY_W'(u_re_r[3]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p6_r.valid <= 1'b0;
    end else begin
      p6_r <= p5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p5_r.valid) begin
      v_re_r[0] <= BFLY_W'(u_re_r[0]) + BFLY_W'(u_re_gated_r);
      v_im_r[0] <= BFLY_W'(u_im_r[0]) + BFLY_W'(u_im_gated_r);
      if (bfly_second_r) begin
        v_re_r[2] <= BFLY_W'(u_re_r[0]) - BFLY_W'(u_re_r[2]);
        v_re_r[1] <= inverse_r ? odd_b_re : odd_a_re;
        v_re_r[3] <= inverse_r ? odd_a_re : odd_b_re;
      end else begin
        for (int m = 1; m < NUM_LANE; m++) begin
          v_re_r[m] <= BFLY_W'(u_re_r[m]);
        end
      end
      if (bfly_second_beat_r) begin
        v_im_r[2] <= BFLY_W'(u_im_r[0]) - BFLY_W'(u_im_r[2]);
        v_im_r[1] <= inverse_r ? odd_b_im : odd_a_im;
        v_im_r[3] <= inverse_r ? odd_a_im : odd_b_im;
      end else begin
        for (int m = 1; m < NUM_LANE; m++) begin
          v_im_r[m] <= BFLY_W'(u_im_r[m]);
        end
      end
    end
  end

  // ===========================================================================
  // P7 accumulate and clamp
  // ===========================================================================

  // Lanes that start from the beat value instead of the accumulator, taken
  // with the P6 beat so that the accumulator loop sees a register
  logic [NUM_LANE-1:0] acc_lane;
  logic [NUM_LANE-1:0] row_en;
  logic [NUM_LANE-1:0] load_re_r;
  logic [NUM_LANE-1:0] load_im_r;

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      row_en[m] = 2'(m) <= i_cfg.rows;
    end
    acc_lane = kind_mat ? row_en : (kind_sum ? 4'b0001 : 4'b0000);
  end

  always_ff @(posedge i_clk) begin
    if (p5_r.valid) begin
      load_re_r <= ~acc_lane | {NUM_LANE{p5_r.clear}};
      load_im_r <= ~acc_lane | {NUM_LANE{p5_r.clear}};
    end
  end

  beat_t                      p7_r;
  logic signed [   ACC_W-1:0] acc_re_r      [NUM_LANE];
  logic signed [   ACC_W-1:0] acc_im_r      [NUM_LANE];
  logic        [NUM_LANE-1:0] acc_over_re_r;
  logic        [NUM_LANE-1:0] acc_over_im_r;
  logic                       acc_busy;

  ak_cmac_acc u_acc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_beat   (p6_r),
      .i_load_re(load_re_r),
      .i_load_im(load_im_r),
      .i_v_re   (v_re_r),
      .i_v_im   (v_im_r),
      .o_beat   (p7_r),
      .o_acc_re (acc_re_r),
      .o_acc_im (acc_im_r),
      .o_over_re(acc_over_re_r),
      .o_over_im(acc_over_im_r),
      .o_busy   (acc_busy)
  );

  // ===========================================================================
  // P8 and P9 convergent rounding and saturation
  // ===========================================================================

  logic [NUM_LANE-1:0] lane_en;

  always_comb begin
    case (i_cfg.kind)
      PK_FFT:  lane_en = 4'b1111;
      PK_VMUL: lane_en = p7_r.mask;
      PK_MAT:  lane_en = row_en;
      PK_VSUM: lane_en = i_cfg.quad ? 4'b0001 : {1'b0, p7_r.mask[2], 1'b0, p7_r.mask[0]};
      default: lane_en = 4'b0001;
    endcase
  end

  beat_t                      p8_r;
  logic        [NUM_LANE-1:0] p8_en_r;
  logic signed [   ACC_W-1:0] q_re_r  [NUM_LANE];
  logic signed [   ACC_W-1:0] q_im_r  [NUM_LANE];
  logic        [NUM_LANE-1:0] up_re_r;
  logic        [NUM_LANE-1:0] up_im_r;

  function automatic logic [ACC_W:0] round_first(input logic signed [ACC_W-1:0] value,
                                                 input logic [SHIFT_W-1:0] shift);
    logic signed [ACC_W-1:0] quotient;
    logic        [ACC_W-1:0] half;
    logic                    up;
    quotient = value >>> shift;
    half     = ACC_W'(1) << (shift - 1'b1);
    if (shift == '0) begin
      up = 1'b0;
    end else begin
      up = (|(value & half)) && ((|(value & (half - ACC_W'(1)))) || quotient[0]);
    end
    return {up, quotient};
  endfunction

  logic [SHIFT_W-1:0] round_shift;
  assign round_shift = i_cfg.shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p8_r.valid <= 1'b0;
      p8_en_r    <= '0;
    end else begin
      p8_r       <= p7_r;
      p8_r.valid <= p7_r.valid && p7_r.emit;
      p8_en_r    <= lane_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p7_r.valid && p7_r.emit) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        {up_re_r[m], q_re_r[m]} <= round_first(acc_re_r[m], round_shift);
        {up_im_r[m], q_im_r[m]} <= round_first(acc_im_r[m], round_shift);
      end
    end
  end

  function automatic logic [SAMPLE_W:0] round_second(input logic signed [ACC_W-1:0] quotient,
                                                     input logic up);
    logic high_ones;
    logic high_zeros;
    logic below_min;
    logic sat_pos;
    logic sat_neg;
    high_ones = &quotient[ACC_W-1:SAMPLE_W-1];
    high_zeros = ~|quotient[ACC_W-1:SAMPLE_W-1];
    sat_pos    = (!quotient[ACC_W-1] && !high_zeros)
               || (high_zeros && (&quotient[SAMPLE_W-2:0]) && up);

    // -32769 rounded up is -32768, which is in range
    below_min = (&quotient[ACC_W-1:SAMPLE_W]) && !quotient[SAMPLE_W-1] && (&quotient[SAMPLE_W-2:0]);
    sat_neg = quotient[ACC_W-1] && !high_ones && !(below_min && up);
    if (sat_pos) begin
      return {1'b1, 16'h7FFF};
    end else if (sat_neg) begin
      return {1'b1, 16'h8000};
    end else begin
      return {1'b0, quotient[SAMPLE_W-1:0] + SAMPLE_W'(up)};
    end
  endfunction

  // The clear and emit flags are not needed after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                 p9_r;
  /* verilator lint_on UNUSEDSIGNAL */
  cbeat_t                out_r;
  logic   [NUM_LANE-1:0] out_sat_re_r;
  logic   [NUM_LANE-1:0] out_sat_im_r;

  cbeat_t                out_nxt;
  logic   [NUM_LANE-1:0] out_sat_re;
  logic   [NUM_LANE-1:0] out_sat_im;

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      {out_sat_re[m], out_nxt[m].re} = round_second(q_re_r[m], up_re_r[m]);
      {out_sat_im[m], out_nxt[m].im} = round_second(q_im_r[m], up_im_r[m]);
      if (!p8_en_r[m]) begin
        out_nxt[m]    = '0;
        out_sat_re[m] = 1'b0;
        out_sat_im[m] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p9_r.valid   <= 1'b0;
      out_sat_re_r <= '0;
      out_sat_im_r <= '0;
    end else begin
      p9_r         <= p8_r;
      out_sat_re_r <= p8_r.valid ? out_sat_re : '0;
      out_sat_im_r <= p8_r.valid ? out_sat_im : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p8_r.valid) begin
      out_r <= out_nxt;
    end
  end

  // ===========================================================================
  // Output packing and job results
  // ===========================================================================

  cbeat_t          pack_r;
  logic            oq_push;
  oq_entry_t       oq_in;
  logic      [1:0] pair_lane;
  logic      [2:0] sum_words;

  // A pair sum gives one or two words a beat, in lanes 0 and 2
  always_comb begin
    pair_lane = {p9_r.lane[1], 1'b1};
    sum_words = 3'(p9_r.lane) + 3'd1 + 3'(!i_cfg.quad && p9_r.mask[2]);
  end

  always_comb begin
    oq_push    = p9_r.valid && p9_r.push;
    oq_in.data = out_r;
    oq_in.mask = 4'b1111;
    if (i_cfg.kind == PK_VMUL) begin
      oq_in.mask = p9_r.mask;
    end else if (i_cfg.kind == PK_CORR) begin
      oq_in.data = pack_r;
      oq_in.data[p9_r.lane] = out_r[0];
      oq_in.mask = 4'((5'd2 << p9_r.lane) - 5'd1);
    end else if (i_cfg.kind == PK_VSUM) begin
      oq_in.data = pack_r;
      oq_in.data[p9_r.lane] = out_r[0];
      if (!i_cfg.quad) begin
        oq_in.data[pair_lane] = out_r[2];
      end
      oq_in.mask = 4'((5'd1 << sum_words) - 5'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      pack_r <= '0;
    end else if (p9_r.valid && (i_cfg.kind == PK_CORR || i_cfg.kind == PK_VSUM)) begin
      pack_r[p9_r.lane] <= out_r[0];
      if (i_cfg.kind == PK_VSUM && !i_cfg.quad) begin
        pack_r[pair_lane] <= out_r[2];
      end
    end
  end

  ak_cmac_result u_result (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_start  (i_job_start),
      .i_pass_start (i_pass_start),
      .i_fft_push   (p9_r.valid && p9_r.push && i_cfg.kind == PK_FFT),
      .i_dot_valid  (p9_r.valid && p9_r.result),
      .i_out        (out_r),
      .i_out_sat_re (out_sat_re_r),
      .i_out_sat_im (out_sat_im_r),
      .i_acc_over_re(acc_over_re_r),
      .i_acc_over_im(acc_over_im_r),
      .o_out_or     (o_out_or),
      .o_dot        (o_dot),
      .o_sat_count  (o_sat_count),
      .o_sat_any    (o_sat_any)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================

  localparam int unsigned OQ_AW = $clog2(OQ_DEPTH);

  oq_entry_t [OQ_DEPTH-1:0] oq_mem_r;
  logic      [   OQ_AW-1:0] oq_wr_r;
  logic      [   OQ_AW-1:0] oq_rd_r;
  logic      [     OQ_AW:0] oq_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      oq_wr_r    <= '0;
      oq_rd_r    <= '0;
      oq_count_r <= '0;
    end else begin
      if (oq_push) begin
        oq_mem_r[oq_wr_r] <= oq_in;
        oq_wr_r           <= oq_wr_r + 1'b1;
      end
      if (i_oq_pop) begin
        oq_rd_r <= oq_rd_r + 1'b1;
      end
      oq_count_r <= oq_count_r + (OQ_AW + 1)'(oq_push) - (OQ_AW + 1)'(i_oq_pop);
    end
  end

  assign o_oq_valid = oq_count_r != '0;
  assign o_oq_empty = oq_count_r == '0;
  assign o_oq_head = oq_mem_r[oq_rd_r];

  assign o_busy = p1_r.valid || p2_r.valid || mul_busy || p4_r.valid
               || p5_r.valid || p6_r.valid || acc_busy || p8_r.valid || p9_r.valid
               || (mat_left_r != 2'd0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_oq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    oq_push |-> (oq_count_r < (OQ_AW + 1)'(OQ_DEPTH)) || i_oq_pop);

  a_oq_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_oq_pop |-> oq_count_r != '0);

  a_twiddle_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_r.valid && kind_fft |-> tw_e3_r < TWI_W'(768));

  a_pass_flags_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p4_r.valid || p5_r.valid |-> bfly_r == level_one && join_r == level_two
    && bfly_second_r == join_r && bfly_beat_r == bfly_r && join_beat_r == join_r
    && inverse_r == i_cfg.inverse && conj_r == (kind_pair && i_cfg.conj));

  a_take_not_expanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take && i_take_beat.valid |-> mat_left_r == 2'd0);

endmodule
