// =============================================================================
// ak_dfe_det.sv : autocorrelation detector, noise floor and AGC
// =============================================================================

module ak_dfe_det
  import ak_pkg::*;
  import ak_dfe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and channel state
    input logic                                i_run,
    input logic                                i_start,
    input logic                                i_armed,
    input logic                                i_capture,
    input det_cfg_t                            i_cfg,
    input agc_cfg_t                            i_agc,
    input logic     [NUM_GAIN-1:0][GAIN_W-1:0] i_gain,

    // Registered port samples
    input logic [NUM_SPORT-1:0]            i_port_valid,
    input logic [NUM_SPORT-1:0][ADC_W-1:0] i_sample_i,
    input logic [NUM_SPORT-1:0][ADC_W-1:0] i_sample_q,

    // Search point taken, and the channel's sample at or past it
    input logic i_mute,
    input logic i_restart,

    // Trigger and gain step
    output logic                            o_fire,
    output logic                            o_agc_set,
    output logic [NUM_GAIN-1:0][GAIN_W-1:0] o_agc_gain,

    // Status
    output logic       [LEVEL_W-1:0] o_nf,
    output det_state_e               o_state,
    output logic       [DWELL_W-1:0] o_count,
    output logic       [FIRES_W-1:0] o_fires
);

  localparam int unsigned PROD_W = 2 * ADC_W;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned DIFF_W = TERM_W + 1;
  localparam int unsigned SUM_W = TERM_W + $clog2(DET_LEN);
  localparam int unsigned MAG_W = SUM_W;
  localparam int unsigned THR_W = 8;
  localparam int unsigned CMP_W = MAG_W + THR_W;

  typedef logic signed [ADC_W-1:0] sample_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // ===========================================================================
  // A: sample and its delayed copy
  // ===========================================================================

  sample_t                 delay_i_r  [DET_LEN];
  sample_t                 delay_q_r  [DET_LEN];
  logic                    a_valid_r;
  sample_t                 a_i_r;
  sample_t                 a_q_r;
  sample_t                 a_di_r;
  sample_t                 a_dq_r;

  logic                    in_valid;
  sample_t                 in_i;
  sample_t                 in_q;
  logic    [DET_LEN_W-1:0] delay_tap;
  logic    [DET_LEN_W-1:0] window_tap;

  // Port numbers 5 to 7 select no port
  always_comb begin
    in_valid = 1'b0;
    in_i     = '0;
    in_q     = '0;
    for (int p = 0; p < NUM_SPORT; p++) begin
      if (i_cfg.port == 3'(p)) begin
        in_valid = i_run && i_port_valid[p];
        in_i     = i_sample_i[p];
        in_q     = i_sample_q[p];
      end
    end
    delay_tap  = i_cfg.delay - DET_LEN_W'(1);
    window_tap = i_cfg.window - DET_LEN_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= in_valid;
    end
  end

  // Restart flag, carried with the first detector sample taken with or after
  // the channel's sample at the search point. A new search point cancels
  // the flags in flight.
  localparam int unsigned FLAG_DEPTH = 8;

  logic                  restart_wait_r;
  logic                  a_restart_r;
  logic [FLAG_DEPTH-1:0] restart_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_mute) begin
      restart_wait_r <= 1'b0;
      a_restart_r    <= 1'b0;
      restart_r      <= '0;
    end else begin
      restart_wait_r <= (restart_wait_r || i_restart) && !in_valid;
      a_restart_r    <= in_valid && (restart_wait_r || i_restart);
      restart_r      <= {restart_r[FLAG_DEPTH-2:0], a_restart_r};
    end
  end

  // Delay line, window and sums are cleared while the channel is disabled,
  // which it is from the first edge after reset, so they leave the reset
  // input alone and keep its fan-out small.
  always_ff @(posedge i_clk) begin
    if (!i_run) begin
      for (int k = 0; k < DET_LEN; k++) begin
        delay_i_r[k] <= '0;
        delay_q_r[k] <= '0;
      end
      a_i_r  <= '0;
      a_q_r  <= '0;
      a_di_r <= '0;
      a_dq_r <= '0;
    end else begin
      if (in_valid) begin
        a_i_r        <= in_i;
        a_q_r        <= in_q;
        a_di_r       <= delay_i_r[delay_tap];
        a_dq_r       <= delay_q_r[delay_tap];
        delay_i_r[0] <= in_i;
        delay_q_r[0] <= in_q;
        for (int k = 1; k < DET_LEN; k++) begin
          delay_i_r[k] <= delay_i_r[k-1];
          delay_q_r[k] <= delay_q_r[k-1];
        end
      end
    end
  end

  // ===========================================================================
  // B: products in halves
  // ===========================================================================

  // Each 12 x 12 product is formed as two 12 x 6 halves of the delayed
  // operand, and C adds the four halves of each term. A whole product does
  // not fit one stage with the fan-out of its operands.
  localparam int unsigned HALF_W = ADC_W / 2;
  localparam int unsigned PART_W = ADC_W + HALF_W + 1;

  typedef logic signed [PART_W-1:0] part_t;

  typedef struct packed {
    part_t high;
    part_t low;
  } halves_t;

  function automatic halves_t product_halves(sample_t value, sample_t delayed);
    product_halves.high = PART_W'(value * $signed(delayed[ADC_W-1:HALF_W]));
    product_halves.low  = PART_W'(value * $signed({1'b0, delayed[HALF_W-1:0]}));
  endfunction

  function automatic term_t term_of(halves_t halves);
    term_of = (TERM_W'(halves.high) <<< HALF_W) + TERM_W'(halves.low);
  endfunction

  logic    b_valid_r;
  halves_t b_ii_r;
  halves_t b_qq_r;
  halves_t b_qi_r;
  halves_t b_iq_r;
  halves_t b_pi_r;
  halves_t b_pq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_ii_r <= product_halves(a_i_r, a_di_r);
    b_qq_r <= product_halves(a_q_r, a_dq_r);
    b_qi_r <= product_halves(a_q_r, a_di_r);
    b_iq_r <= product_halves(a_i_r, a_dq_r);
    b_pi_r <= product_halves(a_di_r, a_di_r);
    b_pq_r <= product_halves(a_dq_r, a_dq_r);
  end

  // ===========================================================================
  // C: correlation and power terms
  // ===========================================================================

  logic  c_valid_r;
  term_t c_cr_r;
  term_t c_ci_r;
  term_t c_p_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_cr_r <= term_of(b_ii_r) + term_of(b_qq_r);
    c_ci_r <= term_of(b_qi_r) - term_of(b_iq_r);
    c_p_r  <= term_of(b_pi_r) + term_of(b_pq_r);
  end

  // ===========================================================================
  // D: window, term entering minus term leaving
  // ===========================================================================

  term_t                       win_cr_r   [DET_LEN];
  term_t                       win_ci_r   [DET_LEN];
  term_t                       win_p_r    [DET_LEN];
  logic                        d_valid_r;
  logic signed [   DIFF_W-1:0] d_cr_r;
  logic signed [   DIFF_W-1:0] d_ci_r;
  logic signed [   DIFF_W-1:0] d_p_r;
  term_t                       leave_cr_r;
  term_t                       leave_ci_r;
  term_t                       leave_p_r;
  logic                        window_one;
  logic        [DET_LEN_W-1:0] leave_tap;

  // The term that leaves the window with the next sample is picked as this
  // one enters, so that the window mux does not sit before the subtraction.
  // It is the one that will then be W - 1 entries back.
  assign window_one = (window_tap == '0);
  assign leave_tap  = window_tap - DET_LEN_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_run) begin
      for (int k = 0; k < DET_LEN; k++) begin
        win_cr_r[k] <= '0;
        win_ci_r[k] <= '0;
        win_p_r[k]  <= '0;
      end
      d_cr_r     <= '0;
      d_ci_r     <= '0;
      d_p_r      <= '0;
      leave_cr_r <= '0;
      leave_ci_r <= '0;
      leave_p_r  <= '0;
    end else begin
      if (c_valid_r) begin
        d_cr_r      <= DIFF_W'(c_cr_r) - DIFF_W'(leave_cr_r);
        d_ci_r      <= DIFF_W'(c_ci_r) - DIFF_W'(leave_ci_r);
        d_p_r       <= DIFF_W'(c_p_r) - DIFF_W'(leave_p_r);
        leave_cr_r  <= window_one ? c_cr_r : win_cr_r[leave_tap];
        leave_ci_r  <= window_one ? c_ci_r : win_ci_r[leave_tap];
        leave_p_r   <= window_one ? c_p_r : win_p_r[leave_tap];
        win_cr_r[0] <= c_cr_r;
        win_ci_r[0] <= c_ci_r;
        win_p_r[0]  <= c_p_r;
        for (int k = 1; k < DET_LEN; k++) begin
          win_cr_r[k] <= win_cr_r[k-1];
          win_ci_r[k] <= win_ci_r[k-1];
          win_p_r[k]  <= win_p_r[k-1];
        end
      end else begin
        d_cr_r <= '0;
        d_ci_r <= '0;
        d_p_r  <= '0;
      end
    end
  end

  // ===========================================================================
  // E: window sums
  // ===========================================================================

  logic                    e_valid_r;
  logic signed [SUM_W-1:0] sum_cr_r;
  logic signed [SUM_W-1:0] sum_ci_r;
  logic signed [SUM_W-1:0] sum_p_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_run) begin
      sum_cr_r <= '0;
      sum_ci_r <= '0;
      sum_p_r  <= '0;
    end else begin
      // a cycle without a sample carries zero differences, so the sums need
      // no enable in this stage
      sum_cr_r <= sum_cr_r + SUM_W'(d_cr_r);
      sum_ci_r <= sum_ci_r + SUM_W'(d_ci_r);
      sum_p_r  <= sum_p_r + SUM_W'(d_p_r);
    end
  end

  // ===========================================================================
  // Noise-floor shift and product pieces
  // ===========================================================================

  // The shift amount is held decoded beside the noise-floor loop, because
  // the shared setting register fans out too far for the one-cycle update. It can
  // trail the setting by a cycle, since DET_CFG changes only while the
  // detector is stopped.
  localparam int unsigned NUM_SHIFT = 1 << SHIFT_W;

  logic [NUM_SHIFT-1:0] shift_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shift_sel_r <= NUM_SHIFT'(1);
    else shift_sel_r <= NUM_SHIFT'(1) << i_cfg.nf_shift;
  end

  function automatic logic [POW_W-1:0] shift_down(logic [POW_W-1:0] value,
                                                  logic [NUM_SHIFT-1:0] sel);
    shift_down = '0;
    for (int k = 0; k < NUM_SHIFT; k++) begin
      shift_down |= sel[k] ? (value >> k) : '0;
    end
  endfunction

  // Noise-floor update NF - (NF >> S) + (P >> S) as a carry-save step and a
  // carry-select add in blocks. Synthesis builds plain rippling adders, which
  // are too slow for this loop at full width.
  localparam int unsigned NF_BLOCK = 10;
  localparam int unsigned NUM_NF_BLOCK = POW_W / NF_BLOCK;

  function automatic logic [POW_W-1:0] nf_update(logic [POW_W-1:0] nf, logic [POW_W-1:0] nf_shift,
                                                 logic [POW_W-1:0] p_shift);
    logic [POW_W-1:0] minus;
    logic [POW_W-1:0] sum;
    logic [POW_W-1:0] carry;
    logic [POW_W-1:0] result;
    logic [NF_BLOCK:0] block0;
    logic [NF_BLOCK:0] block1;
    logic cin;
    // the subtraction's +1 enters at the free bit 0 of the carry word
    minus = ~nf_shift;
    sum = nf ^ minus ^ p_shift;
    carry = {
      (nf[POW_W-2:0] & minus[POW_W-2:0]) | (nf[POW_W-2:0] & p_shift[POW_W-2:0]) |
             (minus[POW_W-2:0] & p_shift[POW_W-2:0]),
      1'b1
    };
    cin = 1'b0;
    for (int k = 0; k < NUM_NF_BLOCK; k++) begin
      block0 = (NF_BLOCK + 1)'(sum[k*NF_BLOCK+:NF_BLOCK]) +
               (NF_BLOCK + 1)'(carry[k*NF_BLOCK+:NF_BLOCK]);
      block1 = (NF_BLOCK + 1)'(sum[k*NF_BLOCK+:NF_BLOCK]) +
               (NF_BLOCK + 1)'(carry[k*NF_BLOCK+:NF_BLOCK]) + (NF_BLOCK + 1)'(1);
      result[k*NF_BLOCK+:NF_BLOCK] = cin ? block1[NF_BLOCK-1:0] : block0[NF_BLOCK-1:0];
      cin = cin ? block1[NF_BLOCK] : block0[NF_BLOCK];
    end
    nf_update = result;
  endfunction

  // The 8 x 30 threshold and gate products are summed as shifted rows over
  // three stages: pairs of rows, pairs of pairs, then the whole. A product
  // in one stage, with the fan-out of its setting, is too slow.
  localparam int unsigned PAIR_W = POW_W + 2;
  localparam int unsigned QUAD_W = POW_W + 4;
  localparam int unsigned NUM_PAIR = THR_W / 2;
  localparam int unsigned NUM_QUAD = THR_W / 4;

  typedef logic [NUM_PAIR-1:0][PAIR_W-1:0] pairs_t;
  typedef logic [NUM_QUAD-1:0][QUAD_W-1:0] quads_t;

  function automatic pairs_t product_pairs(logic [THR_W-1:0] factor, logic [POW_W-1:0] value);
    for (int k = 0; k < NUM_PAIR; k++) begin
      product_pairs[k] = (factor[2*k] ? PAIR_W'(value) : '0) +
                         (factor[2*k+1] ? (PAIR_W'(value) << 1) : '0);
    end
  endfunction

  function automatic quads_t product_quads(pairs_t pairs);
    for (int k = 0; k < NUM_QUAD; k++) begin
      product_quads[k] = QUAD_W'(pairs[2*k]) + (QUAD_W'(pairs[2*k+1]) << 2);
    end
  endfunction

  function automatic logic [CMP_W-1:0] product_sum(quads_t quads);
    product_sum = CMP_W'(quads[0]) + (CMP_W'(quads[1]) << 4);
  endfunction

  // ===========================================================================
  // F: magnitudes, threshold pieces, power shifted for the noise floor
  // ===========================================================================

  logic               f_valid_r;
  logic   [MAG_W-1:0] f_ar_r;
  logic   [MAG_W-1:0] f_ai_r;
  logic   [POW_W-1:0] f_p_r;
  logic   [POW_W-1:0] f_p_shift_r;
  pairs_t             f_hi_r;
  pairs_t             f_lo_r;
  logic   [POW_W-1:0] e_p;

  assign e_p = sum_p_r[POW_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      f_valid_r <= 1'b0;
    end else begin
      f_valid_r <= e_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    f_ar_r      <= sum_cr_r[SUM_W-1] ? $unsigned(-sum_cr_r) : $unsigned(sum_cr_r);
    f_ai_r      <= sum_ci_r[SUM_W-1] ? $unsigned(-sum_ci_r) : $unsigned(sum_ci_r);
    f_p_r       <= e_p;
    f_p_shift_r <= e_p >> i_cfg.nf_shift;
    f_hi_r      <= product_pairs(i_cfg.th_hi, e_p);
    f_lo_r      <= product_pairs(i_cfg.th_lo, e_p);
  end

  // ===========================================================================
  // G: noise floor, larger and smaller magnitude, gate pieces
  // ===========================================================================

  logic               g_valid_r;
  logic   [MAG_W-1:0] g_max_r;
  logic   [MAG_W-1:0] g_min_r;
  logic   [POW_W-1:0] g_p_r;
  logic   [POW_W-1:0] nf_r;
  quads_t             g_hi_r;
  quads_t             g_lo_r;
  pairs_t             g_gate_r;

  // Capture flag of each sample, taken when the sample enters stage A and
  // carried to the update
  localparam int unsigned CAP_DEPTH = 6;
  logic [CAP_DEPTH-1:0] cap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) cap_r <= '0;
    else cap_r <= {cap_r[CAP_DEPTH-2:0], i_capture};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      g_valid_r <= 1'b0;
    end else begin
      g_valid_r <= f_valid_r;
    end
  end

  // The update is a three-input add, kept in one stage so that each sample
  // sees the estimate left by the one before it. NF clears only with the
  // enable and holds while the channel is disabled, so that firmware can
  // read it after stopping capture.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      nf_r <= '0;
    end else if (i_run && f_valid_r && !cap_r[CAP_DEPTH-1]) begin
      // frozen while the channel's packet is captured, so that a long
      // packet does not raise the gate for the next detection
      nf_r <= nf_update(nf_r, shift_down(nf_r, shift_sel_r), f_p_shift_r);
    end
  end

  // The gate pieces take nf_r before this sample's own update, which is the
  // estimate left by the sample before it
  always_ff @(posedge i_clk) begin
    g_max_r  <= (f_ar_r >= f_ai_r) ? f_ar_r : f_ai_r;
    g_min_r  <= (f_ar_r >= f_ai_r) ? f_ai_r : f_ar_r;
    g_p_r    <= f_p_r;
    g_hi_r   <= product_quads(f_hi_r);
    g_lo_r   <= product_quads(f_lo_r);
    g_gate_r <= product_pairs(i_cfg.gate, nf_r);
  end

  // ===========================================================================
  // H: metric, threshold products, gate pairs
  // ===========================================================================

  logic               h_valid_r;
  logic   [  MAG_W:0] h_metric_r;
  logic   [CMP_W-1:0] h_hi_r;
  logic   [CMP_W-1:0] h_lo_r;
  quads_t             h_gate_r;
  logic   [POW_W-1:0] h_p_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      h_valid_r <= 1'b0;
    end else begin
      h_valid_r <= g_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    h_metric_r <= (MAG_W + 1)'(g_max_r) + (MAG_W + 1)'(g_min_r >> 1);
    h_hi_r     <= product_sum(g_hi_r);
    h_lo_r     <= product_sum(g_lo_r);
    h_gate_r   <= product_quads(g_gate_r);
    h_p_r      <= g_p_r;
  end

  // ===========================================================================
  // I: threshold compares
  // ===========================================================================

  logic           i_valid_r;
  logic           i_hi_r;
  logic           i_lo_r;
  logic           i_gate_r;
  logic           i_above_r;
  logic           i_below_r;
  logic [CMP_W:0] metric_scaled;

  assign metric_scaled = (CMP_W + 1)'(h_metric_r) << THR_W;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      i_valid_r <= 1'b0;
    end else begin
      i_valid_r <= h_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    i_hi_r    <= (h_p_r != '0) && (metric_scaled >= (CMP_W + 1)'(h_hi_r));
    i_lo_r    <= (h_p_r != '0) && (metric_scaled >= (CMP_W + 1)'(h_lo_r));
    i_gate_r  <= (CMP_W'(h_p_r) << 4) > product_sum(h_gate_r);
    i_above_r <= h_p_r > POW_W'(i_agc.hi);
    i_below_r <= h_p_r < POW_W'(i_agc.lo);
  end

  // ===========================================================================
  // J: decision and AGC step
  // ===========================================================================

  det_state_e state_r, state_nxt;
  logic [DWELL_W-1:0] count_r, count_nxt;
  logic [SETTLE_W-1:0] settle_r, settle_nxt;
  logic       [FIRES_W-1:0] fires_r;
  logic                     fire_r;
  logic                     fire;
  logic       [DWELL_W-1:0] dwell;
  logic                     agc_decide;
  logic                     i_restart_r;
  logic                     mute_r;
  logic                     mute;
  det_state_e               state_from;
  logic       [DWELL_W-1:0] count_from;

  // Fires are muted from a search point until its restart sample is decided
  assign i_restart_r = restart_r[FLAG_DEPTH-1];
  assign mute        = i_mute || (mute_r && !(i_valid_r && i_restart_r));
  assign state_from  = i_restart_r ? DET_SEARCH : state_r;
  assign count_from  = i_restart_r ? '0 : count_r;

  assign dwell       = (i_cfg.dwell == '0) ? DWELL_W'(1) : i_cfg.dwell;

  // Gain step on the mapped words, saturating at both ends
  localparam logic [GAIN_W:0] GAIN_UP_MAX = (GAIN_W + 1)'(GAIN_MAX);

  logic [NUM_GAIN-1:0] word_changed;
  logic [    GAIN_W:0] gain_up;

  always_comb begin
    o_agc_gain   = i_gain;
    word_changed = '0;
    gain_up      = '0;
    for (int k = 0; k < NUM_GAIN; k++) begin
      if (i_agc.map[k]) begin
        if (i_above_r) begin
          o_agc_gain[k] = (i_gain[k] > i_agc.step) ? i_gain[k] - i_agc.step : '0;
        end else if (i_below_r) begin
          gain_up       = {1'b0, i_gain[k]} + {1'b0, i_agc.step};
          o_agc_gain[k] = (gain_up > GAIN_UP_MAX) ? GAIN_W'(GAIN_MAX) : gain_up[GAIN_W-1:0];
        end
      end
      word_changed[k] = (o_agc_gain[k] != i_gain[k]);
    end
  end

  always_comb begin
    state_nxt  = state_from;
    count_nxt  = count_from;
    settle_nxt = settle_r;
    fire       = 1'b0;
    agc_decide = 1'b0;

    if (i_valid_r) begin
      if (settle_r != '0) begin
        settle_nxt = settle_r - SETTLE_W'(1);
        state_nxt  = DET_SEARCH;
        count_nxt  = '0;
      end else begin
        agc_decide = i_agc.enable && i_armed;
        if (i_cfg.enable) begin
          case (state_from)
            DET_SEARCH: begin
              if (i_hi_r && i_gate_r) begin
                count_nxt = DWELL_W'(1);
                state_nxt = DET_DWELL;
              end
            end
            DET_DWELL: begin
              if (i_lo_r && i_gate_r) begin
                count_nxt = count_from + DWELL_W'(1);
              end else begin
                count_nxt = '0;
                state_nxt = DET_SEARCH;
              end
            end
            default: begin
              if (!i_lo_r) begin
                state_nxt = DET_SEARCH;
              end
            end
          endcase
          if (state_nxt == DET_DWELL && count_nxt >= dwell) begin
            fire      = 1'b1;
            state_nxt = DET_LATCH;
            count_nxt = '0;
          end
        end
      end
    end

    o_agc_set = agc_decide && (|word_changed);
    if (o_agc_set) begin
      settle_nxt = i_agc.settle;
    end
  end

  // Decision state, settle count and fires clear with the enable and hold
  // while the channel is disabled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r  <= DET_SEARCH;
      count_r  <= '0;
      settle_r <= '0;
      fires_r  <= '0;
    end else if (i_run) begin
      state_r  <= state_nxt;
      count_r  <= count_nxt;
      settle_r <= settle_nxt;
      if (fire && fires_r != '1) begin
        fires_r <= fires_r + FIRES_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      fire_r <= 1'b0;
      mute_r <= 1'b0;
    end else begin
      fire_r <= fire && !mute;
      mute_r <= mute;
    end
  end

  // A fire already on its way to the channel is dropped by the search point
  assign o_fire  = fire_r && !i_mute;
  assign o_nf    = nf_r[LEVEL_W-1:0];
  assign o_state = state_r;
  assign o_count = count_r;
  assign o_fires = fires_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The noise-floor adder blocks cover the estimate exactly
  if (NUM_NF_BLOCK * NF_BLOCK != POW_W) begin : g_nf_block_chk
    $error("noise-floor adder blocks do not cover POW_W");
  end

  // Two fires are at least two samples apart. The antecedent samples i_rst_n,
  // because an attempt at the one edge of a one-cycle reset is not disabled
  // when the reset rises right after that edge.
  a_fire_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rst_n && o_fire) |=> !o_fire);

  // No fire and no gain step on a settling sample
  a_no_fire_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid_r && settle_r != '0) |-> !(fire || o_agc_set));

  // Status holds while the channel is disabled
  a_nf_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && !i_run && !i_start) |=> $stable(
      nf_r
  ));

  a_decision_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rst_n && !i_run && !i_start) |=> $stable(
      {state_r, count_r, settle_r, fires_r}
  ));

  // The estimate stays within the power range
  a_nf_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nf_r <= POW_W'(DET_LEN << (2 * ADC_W - 1)));
`endif

endmodule
