// =============================================================================
// ak_calu_dp.sv : complex ALU cluster datapath and output queue
// =============================================================================

module ak_calu_dp
  import ak_pkg::*;
  import ak_calu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job control
    input calu_cfg_t i_cfg,
    input logic      i_job_start,
    input logic      i_flush,

    // Read beat
    input logic                  i_take,
    input cbeat_t                i_rd_a,
    input cbeat_t                i_rd_b,
    input logic   [NUM_LANE-1:0] i_mask,
    input logic                  i_last,

    // Output queue
    output logic      o_oq_valid,
    output oq_entry_t o_oq_head,
    input  logic      i_oq_pop,
    output logic      o_oq_empty,

    // Status and results
    output logic                o_busy,
    output logic [SATCNT_W-1:0] o_sat_count,
    output logic                o_sat_any,
    output logic [    XLEN-1:0] o_max_value,
    output logic [ COUNT_W-1:0] o_max_index,
    output logic [ PHASE_W-1:0] o_end_phase
);

  localparam int unsigned SQ_W = 2 * SAMPLE_W;
  localparam int unsigned KEY_W = SQ_W + 1;
  localparam int unsigned BEAT_W = COUNT_W - 2;

  typedef logic signed [KEY_W-1:0] key_t;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  logic                  valid_r;
  logic                  last_r;
  logic   [NUM_LANE-1:0] mask_r;
  cbeat_t                a_r;
  cbeat_t                b_r;
  logic   [  BEAT_W-1:0] beat_r;
  logic   [  BEAT_W-1:0] beat_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      beat_count_r <= '0;
    end else if (i_take) begin
      beat_count_r <= beat_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    last_r <= i_last;
    mask_r <= i_mask;
    a_r    <= i_rd_a;
    b_r    <= i_rd_b;
    beat_r <= beat_count_r;
  end

  logic alu_in;
  logic mag_in;
  logic max_in;
  logic rot_in;
  logic cordic_in;
  logic demap_in;

  assign alu_in    = valid_r && (i_cfg.path == PATH_ALU);
  assign mag_in    = valid_r && (i_cfg.path == PATH_MAG);
  assign max_in    = valid_r && (i_cfg.path == PATH_MAX);
  assign rot_in    = valid_r && (i_cfg.path == PATH_ROT);
  assign cordic_in = valid_r && (i_cfg.path == PATH_CORDIC);
  assign demap_in  = valid_r && (i_cfg.path == PATH_DEMAP);

  // ===========================================================================
  // Add, subtract and copy
  // ===========================================================================

  function automatic logic signed [SAMPLE_W-1:0] sat16(input logic signed [SAMPLE_W:0] value,
                                                       output logic clamped);
    clamped = value > 17'sd32767 || value < -17'sd32768;
    if (value > 17'sd32767) begin
      return 16'sh7fff;
    end else if (value < -17'sd32768) begin
      return -16'sh8000;
    end
    return SAMPLE_W'(value);
  endfunction

  cbeat_t                  alu_nxt;
  logic   [2*NUM_LANE-1:0] alu_clamp;

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      logic signed [SAMPLE_W:0] re;
      logic signed [SAMPLE_W:0] im;
      if (i_cfg.sub) begin
        re = (SAMPLE_W + 1)'(a_r[m].re) - (SAMPLE_W + 1)'(b_r[m].re);
        im = (SAMPLE_W + 1)'(a_r[m].im) - (SAMPLE_W + 1)'(b_r[m].im);
      end else begin
        re = (SAMPLE_W + 1)'(a_r[m].re) + (SAMPLE_W + 1)'(b_r[m].re);
        im = (SAMPLE_W + 1)'(a_r[m].im) + (SAMPLE_W + 1)'(b_r[m].im);
      end
      alu_nxt[m].re = sat16(re, alu_clamp[2*m]);
      alu_nxt[m].im = sat16(im, alu_clamp[2*m+1]);
      if (i_cfg.copy) begin
        alu_nxt[m]       = a_r[m];
        alu_clamp[2*m]   = 1'b0;
        alu_clamp[2*m+1] = 1'b0;
      end
      if (!mask_r[m]) begin
        alu_clamp[2*m]   = 1'b0;
        alu_clamp[2*m+1] = 1'b0;
      end
    end
  end

  logic                    alu_valid_r;
  logic   [  NUM_LANE-1:0] alu_mask_r;
  cbeat_t                  alu_r;
  logic   [2*NUM_LANE-1:0] alu_events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      alu_valid_r <= 1'b0;
    end else begin
      alu_valid_r <= alu_in;
    end
  end

  always_ff @(posedge i_clk) begin
    alu_mask_r   <= mask_r;
    alu_r        <= alu_nxt;
    alu_events_r <= alu_in ? alu_clamp : '0;
  end

  // ===========================================================================
  // Squared magnitude, shared by MAG2 and MAX
  // ===========================================================================

  logic    [         2:0]                             sq_valid_r;
  logic    [         2:0][NUM_LANE-1:0]               sq_mask_r;
  logic    [         2:0][  BEAT_W-1:0]               sq_beat_r;
  square_t [NUM_LANE-1:0][         1:0]               sq_part_r;
  logic    [NUM_LANE-1:0][         1:0][    SQ_W-1:0] sq_r;
  logic    [         1:0][NUM_LANE-1:0][SAMPLE_W-1:0] real_r;
  key_t    [NUM_LANE-1:0]                             key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sq_valid_r <= '0;
    end else begin
      sq_valid_r <= {sq_valid_r[1:0], mag_in || max_in};
    end
  end

  // Squares from byte products, summed a stage later
  always_ff @(posedge i_clk) begin
    sq_mask_r <= {sq_mask_r[1:0], mask_r};
    sq_beat_r <= {sq_beat_r[1:0], beat_r};
    for (int m = 0; m < NUM_LANE; m++) begin
      sq_part_r[m] <= {split_square(a_r[m].im), split_square(a_r[m].re)};
      sq_r[m]      <= {join_square(sq_part_r[m][1]), join_square(sq_part_r[m][0])};
      real_r[0][m] <= a_r[m].re;
      real_r[1][m] <= real_r[0][m];
      if (i_cfg.key_real) begin
        key_r[m] <= KEY_W'($signed(real_r[1][m]));
      end else begin
        key_r[m] <= $signed({1'b0, sq_r[m][0]}) + $signed({1'b0, sq_r[m][1]});
      end
    end
  end

  // ===========================================================================
  // MAG2: rnd(key, k) as ((2 key) >> k + 1) >> 1, saturated to 32767
  // ===========================================================================

  logic   [         1:0]               mag_valid_r;
  logic   [         1:0][NUM_LANE-1:0] mag_mask_r;
  logic   [NUM_LANE-1:0][SAMPLE_W-1:0] mag_shifted_r;
  cbeat_t                              mag_r;
  logic   [NUM_LANE-1:0]               mag_events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mag_valid_r <= '0;
    end else begin
      mag_valid_r <= {mag_valid_r[0], sq_valid_r[2] && (i_cfg.path == PATH_MAG)};
    end
  end

  always_ff @(posedge i_clk) begin
    mag_mask_r <= {mag_mask_r[0], sq_mask_r[2]};
    for (int m = 0; m < NUM_LANE; m++) begin
      logic [KEY_W:0] doubled;
      logic [SAMPLE_W:0] rounded;
      doubled = {key_r[m], 1'b0} >> i_cfg.shift;
      mag_shifted_r[m] <= (doubled > (KEY_W + 1)'(16'hffff)) ? 16'hffff : doubled[SAMPLE_W-1:0];
      rounded = ({1'b0, mag_shifted_r[m]} + 17'd1) >> 1;
      mag_r[m].im     <= '0;
      mag_r[m].re     <= rounded > 17'd32767 ? 16'sh7fff : SAMPLE_W'(rounded);
      mag_events_r[m] <= rounded > 17'd32767 && mag_mask_r[0][m] && mag_valid_r[0];
    end
  end

  // ===========================================================================
  // MAX: lane pairs, beat winner, running maximum
  // ===========================================================================

  logic                    max_pair_valid_r;
  key_t [        1:0]      max_pair_key_r;
  logic [        1:0][1:0] max_pair_lane_r;
  logic [        1:0]      max_pair_any_r;
  logic [ BEAT_W-1:0]      max_pair_beat_r;
  logic                    max_beat_valid_r;
  key_t                    max_beat_key_r;
  logic [COUNT_W-1:0]      max_beat_index_r;
  logic                    max_have_r;
  key_t                    max_key_r;
  logic [COUNT_W-1:0]      max_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      max_pair_valid_r <= 1'b0;
      max_beat_valid_r <= 1'b0;
    end else begin
      max_pair_valid_r <= sq_valid_r[2] && (i_cfg.path == PATH_MAX);
      max_beat_valid_r <= max_pair_valid_r && (max_pair_any_r != '0);
    end
  end

  // Ties keep the lower lane, so the lowest index wins
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      logic upper;
      upper = sq_mask_r[2][2*p+1] && (!sq_mask_r[2][2*p] || key_r[2*p+1] > key_r[2*p]);
      max_pair_key_r[p]  <= upper ? key_r[2*p+1] : key_r[2*p];
      max_pair_lane_r[p] <= upper ? 2'(2 * p + 1) : 2'(2 * p);
      max_pair_any_r[p]  <= sq_mask_r[2][2*p] || sq_mask_r[2][2*p+1];
    end
    max_pair_beat_r <= sq_beat_r[2];
  end

  always_ff @(posedge i_clk) begin
    logic upper;
    upper = max_pair_any_r[1] && (!max_pair_any_r[0] || max_pair_key_r[1] > max_pair_key_r[0]);
    max_beat_key_r   <= upper ? max_pair_key_r[1] : max_pair_key_r[0];
    max_beat_index_r <= {max_pair_beat_r, upper ? max_pair_lane_r[1] : max_pair_lane_r[0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      max_have_r  <= 1'b0;
      max_key_r   <= '0;
      max_index_r <= '0;
    end else if (max_beat_valid_r && (!max_have_r || max_beat_key_r > max_key_r)) begin
      max_have_r  <= 1'b1;
      max_key_r   <= max_beat_key_r;
      max_index_r <= max_beat_index_r;
    end
  end

  assign o_max_value = XLEN'(max_key_r);
  assign o_max_index = max_index_r;

  // ===========================================================================
  // Rotation, CORDIC and demapper
  // ===========================================================================

  logic                    rot_valid;
  logic   [  NUM_LANE-1:0] rot_mask;
  cbeat_t                  rot_data;
  logic   [2*NUM_LANE-1:0] rot_events;
  logic                    rot_busy;

  ak_calu_nco u_nco (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_start(i_job_start),
      .i_freq     (i_cfg.freq),
      .i_phase    (i_cfg.phase),
      .i_flush    (i_flush),
      .i_valid    (rot_in),
      .i_mask     (mask_r),
      .i_last     (last_r),
      .i_data     (a_r),
      .o_valid    (rot_valid),
      .o_mask     (rot_mask),
      .o_data     (rot_data),
      .o_events   (rot_events),
      .o_end_phase(o_end_phase),
      .o_busy     (rot_busy)
  );

  logic                  cordic_valid;
  logic   [NUM_LANE-1:0] cordic_mask;
  cbeat_t                cordic_data;
  logic   [NUM_LANE-1:0] cordic_events;
  logic                  cordic_busy;

  ak_calu_cordic u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (cordic_in),
      .i_mask  (mask_r),
      .i_data  (a_r),
      .o_valid (cordic_valid),
      .o_mask  (cordic_mask),
      .o_data  (cordic_data),
      .o_events(cordic_events),
      .o_busy  (cordic_busy)
  );

  logic                       demap_push;
  oq_entry_t                  demap_entry;
  logic      [BEAT_BYTES-1:0] demap_events;
  logic                       demap_busy;

  ak_calu_demap u_demap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_job_start (i_job_start),
      .i_modulation(i_cfg.modulation),
      .i_weight    (i_cfg.weight),
      .i_shift     (i_cfg.shift),
      .i_spacing   (i_cfg.spacing),
      .i_scale     (i_cfg.scale),
      .i_valid     (demap_in),
      .i_mask      (mask_r),
      .i_last      (last_r),
      .i_symbols   (a_r),
      .i_weights   (b_r),
      .o_push      (demap_push),
      .o_entry     (demap_entry),
      .o_events    (demap_events),
      .o_busy      (demap_busy)
  );

  // ===========================================================================
  // Output select
  // ===========================================================================

  logic      oq_push;
  oq_entry_t oq_in;

  always_comb begin
    oq_push = 1'b0;
    oq_in   = '0;
    if (alu_valid_r) begin
      oq_push    = 1'b1;
      oq_in.mask = alu_mask_r;
      oq_in.data = alu_r;
    end else if (mag_valid_r[1]) begin
      oq_push    = 1'b1;
      oq_in.mask = mag_mask_r[1];
      oq_in.data = mag_r;
    end else if (rot_valid) begin
      oq_push    = 1'b1;
      oq_in.mask = rot_mask;
      oq_in.data = rot_data;
    end else if (cordic_valid) begin
      oq_push    = 1'b1;
      oq_in.mask = cordic_mask;
      oq_in.data = cordic_data;
    end else if (demap_push) begin
      oq_push = 1'b1;
      oq_in   = demap_entry;
    end
  end

  // ===========================================================================
  // Saturation count
  // ===========================================================================

  logic [BEAT_BYTES-1:0] events;
  logic [           5:0] event_count;
  logic [           5:0] event_count_r;
  logic [  SATCNT_W-1:0] sat_count_r;
  logic                  sat_any_r;
  logic [    SATCNT_W:0] sat_sum;

  always_comb begin
    events = demap_events;
    events[2*NUM_LANE-1:0] = events[2*NUM_LANE-1:0] | alu_events_r | rot_events;
    events[NUM_LANE-1:0] = events[NUM_LANE-1:0] | mag_events_r | cordic_events;
    event_count = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      event_count = event_count + 6'(events[i]);
    end
    sat_sum = {1'b0, sat_count_r} + (SATCNT_W + 1)'(event_count_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      event_count_r <= '0;
      sat_count_r   <= '0;
      sat_any_r     <= 1'b0;
    end else begin
      event_count_r <= event_count;
      if (event_count_r != '0) begin
        sat_count_r <= sat_sum[SATCNT_W] ? '1 : sat_sum[SATCNT_W-1:0];
        sat_any_r   <= 1'b1;
      end
    end
  end

  assign o_sat_count = sat_count_r;
  assign o_sat_any   = sat_any_r;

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
        oq_wr_r <= oq_wr_r + 1'b1;
      end
      if (i_oq_pop) begin
        oq_rd_r <= oq_rd_r + 1'b1;
      end
      oq_count_r <= oq_count_r + (OQ_AW + 1)'(oq_push) - (OQ_AW + 1)'(i_oq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (oq_push) begin
      oq_mem_r[oq_wr_r] <= oq_in;
    end
  end

  assign o_oq_valid = oq_count_r != '0;
  assign o_oq_empty = oq_count_r == '0;
  assign o_oq_head = oq_mem_r[oq_rd_r];

  assign o_busy = valid_r || alu_valid_r || (sq_valid_r != '0) || (mag_valid_r != '0)
               || max_pair_valid_r || max_beat_valid_r || rot_busy || cordic_busy || demap_busy
               || (event_count_r != '0) || (event_count != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_oq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    oq_push |-> (oq_count_r < (OQ_AW + 1)'(OQ_DEPTH)) || i_oq_pop);

  a_oq_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_oq_pop |-> oq_count_r != '0);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {alu_valid_r, mag_valid_r[1], rot_valid, cordic_valid, demap_push}
  ));

endmodule
