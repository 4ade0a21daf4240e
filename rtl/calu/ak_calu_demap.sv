// =============================================================================
// ak_calu_demap.sv : soft demapper, LLR rounding and byte packing
// =============================================================================

module ak_calu_demap
  import ak_pkg::*;
  import ak_calu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Job
    input logic               i_job_start,
    input logic [  MOD_W-1:0] i_modulation,
    input logic               i_weight,
    input logic [SHIFT_W-1:0] i_shift,
    input logic [       15:0] i_spacing,
    input logic [       15:0] i_scale,

    // Symbols and weights
    input logic                  i_valid,
    input logic   [NUM_LANE-1:0] i_mask,
    input logic                  i_last,
    input cbeat_t                i_symbols,
    input cbeat_t                i_weights,

    // Packed LLR words
    output logic                       o_push,
    output oq_entry_t                  o_entry,
    output logic      [BEAT_BYTES-1:0] o_events,
    output logic                       o_busy
);

  localparam int unsigned FOLD_W = 38;
  localparam int unsigned NUM_AXIS = 2;
  localparam int unsigned AXIS_BITS = MAX_BITS / NUM_AXIS;
  localparam int unsigned SHIFTED_W = FOLD_W + 1;
  localparam int unsigned FOLD_STAGES = 4;
  localparam int unsigned PACK_CW = $clog2(PACK_WORDS + 1);

  typedef logic signed [FOLD_W-1:0] fold_t;
  typedef fold_t [NUM_LANE-1:0][NUM_AXIS-1:0][AXIS_BITS-1:0] folds_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef llr_t [NUM_LANE-1:0][NUM_AXIS-1:0][AXIS_BITS-1:0] llrs_t;
  typedef logic [NUM_LANE-1:0][NUM_AXIS-1:0][AXIS_BITS-1:0] flags_t;
  typedef fold_t [NUM_LANE-1:0][AXIS_BITS-2:0] thresholds_t;

  // T - |L| as T + L or T - L over two stages, the low half and its carry
  // first, so that no carry chain runs the whole width in one stage
  localparam int unsigned FOLD_LOW_W = FOLD_W / 2;
  localparam int unsigned FOLD_HIGH_W = FOLD_W - FOLD_LOW_W;

  typedef struct packed {
    logic [FOLD_LOW_W-1:0]  low;
    logic                   carry;
    logic [FOLD_HIGH_W-1:0] threshold;
    logic [FOLD_HIGH_W-1:0] fold;
  } half_t;

  typedef half_t [NUM_LANE-1:0][NUM_AXIS-1:0] halves_t;

  // The carry enters as a low bit of both operands, so that synthesis keeps
  // one adder per sum
  function automatic half_t fold_low(input fold_t threshold, input fold_t fold);
    fold_t                  operand;
    logic                   carry_in;
    logic  [FOLD_LOW_W+1:0] sum;
    half_t                  half;
    operand = fold[FOLD_W-1] ? fold : ~fold;
    carry_in = !fold[FOLD_W-1];
    sum = {1'b0, threshold[FOLD_LOW_W-1:0], 1'b1} + {1'b0, operand[FOLD_LOW_W-1:0], carry_in};
    half.low = sum[FOLD_LOW_W:1];
    half.carry = sum[FOLD_LOW_W+1];
    half.threshold = threshold[FOLD_W-1:FOLD_LOW_W];
    half.fold = operand[FOLD_W-1:FOLD_LOW_W];
    return half;
  endfunction

  function automatic fold_t fold_high(input half_t half);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FOLD_HIGH_W:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    sum = {half.threshold, 1'b1} + {half.fold, half.carry};
    return {sum[FOLD_HIGH_W:1], half.low};
  endfunction

  // ===========================================================================
  // Job constants
  // ===========================================================================

  logic [2:0] axis_bits;
  logic [3:0] symbol_bits;

  always_comb begin
    case (i_modulation)
      3'd0, 3'd1: axis_bits = 3'd1;
      3'd2:       axis_bits = 3'd2;
      3'd3:       axis_bits = 3'd3;
      default:    axis_bits = 3'd4;
    endcase
    symbol_bits = bits_per_symbol(i_modulation);
  end

  // LLRs that exist for the modulation, per axis and bit
  logic [NUM_AXIS-1:0][AXIS_BITS-1:0] used;

  always_comb begin
    for (int a = 0; a < NUM_AXIS; a++) begin
      for (int j = 0; j < AXIS_BITS; j++) begin
        used[a][j] = (3'(j) < axis_bits) && (a == 0 || i_modulation != 3'd0);
      end
    end
  end

  // ===========================================================================
  // Valid, mask and last chain
  // ===========================================================================

  localparam int unsigned STAGES = 14;

  logic [STAGES-1:0]               valid_r;
  logic [STAGES-1:0]               last_r;
  logic [STAGES-2:0][NUM_LANE-1:0] mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    last_r <= {last_r[STAGES-2:0], i_last};
    mask_r <= {mask_r[STAGES-3:0], i_mask};
  end

  // ===========================================================================
  // Stages 1 to 4: scale products
  // ===========================================================================

  // The gain is chosen a stage ahead of the products, which are taken from
  // byte products over three stages. The symbol and spacing products share
  // the gain operand.
  cbeat_t                      symbols_r;
  logic   [NUM_LANE-1:0][15:0] gain_r;

  always_ff @(posedge i_clk) begin
    symbols_r <= i_symbols;
    for (int m = 0; m < NUM_LANE; m++) begin
      gain_r[m] <= i_weight ? i_weights[m].re : i_scale;
    end
  end

  part_t [NUM_LANE-1:0][NUM_AXIS-1:0] scaled_part_r;
  part_t [NUM_LANE-1:0]               spacing_part_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      scaled_part_r[m][0] <= split_product(WIDE_W'(symbols_r[m].re), {1'b0, gain_r[m]});
      scaled_part_r[m][1] <= split_product(WIDE_W'(symbols_r[m].im), {1'b0, gain_r[m]});
      spacing_part_r[m]   <= split_product({1'b0, i_spacing}, {1'b0, gain_r[m]});
    end
  end

  middle_t [NUM_LANE-1:0][NUM_AXIS-1:0] scaled_middle_r;
  middle_t [NUM_LANE-1:0]               spacing_middle_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      for (int a = 0; a < NUM_AXIS; a++) begin
        scaled_middle_r[m][a] <= sum_cross(scaled_part_r[m][a]);
      end
      spacing_middle_r[m] <= sum_cross(spacing_part_r[m]);
    end
  end

  folds_t                      fold_r           [FOLD_STAGES+1];
  logic   [NUM_LANE-1:0][31:0] spacing_scaled_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      fold_r[0][m] <= '0;
      for (int a = 0; a < NUM_AXIS; a++) begin
        fold_r[0][m][a][0] <= FOLD_W'(join_product(scaled_middle_r[m][a]));
      end
      spacing_scaled_r[m] <= 32'(join_product(spacing_middle_r[m]));
    end
  end

  // ===========================================================================
  // Stage 5: thresholds d g 2^(m-j)
  // ===========================================================================

  // The thresholds get a stage of their own, so that no shift by the
  // modulation sits in front of the fold adders.
  thresholds_t threshold_r[FOLD_STAGES-1];

  always_ff @(posedge i_clk) begin
    fold_r[1] <= fold_r[0];
    for (int m = 0; m < NUM_LANE; m++) begin
      for (int j = 1; j < FOLD_STAGES; j++) begin
        threshold_r[0][m][j-1] <= fold_t'(spacing_scaled_r[m]) <<< (axis_bits - 3'(j));
      end
    end
  end

  // ===========================================================================
  // Stages 6 to 11: folds L_j = d g 2^(m-j) - |L_(j-1)|, two stages each
  // ===========================================================================

  halves_t     half_r         [FOLD_STAGES-1];
  folds_t      fold_mid_r     [FOLD_STAGES-1];
  thresholds_t threshold_mid_r[FOLD_STAGES-1];

  for (genvar j = 1; j < FOLD_STAGES; j++) begin : g_fold
    always_ff @(posedge i_clk) begin
      fold_mid_r[j-1]      <= fold_r[j];
      threshold_mid_r[j-1] <= threshold_r[j-1];
      for (int m = 0; m < NUM_LANE; m++) begin
        for (int a = 0; a < NUM_AXIS; a++) begin
          half_r[j-1][m][a] <= fold_low(threshold_r[j-1][m][j-1], fold_r[j][m][a][j-1]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        fold_r[j+1][m] <= fold_mid_r[j-1][m];
        for (int a = 0; a < NUM_AXIS; a++) begin
          fold_r[j+1][m][a][j] <= fold_high(half_r[j-1][m][a]);
        end
      end
    end

    if (j < FOLD_STAGES - 1) begin : g_pass
      always_ff @(posedge i_clk) begin
        threshold_r[j] <= threshold_mid_r[j-1];
      end
    end
  end

  // ===========================================================================
  // Stage 12: shift, (2L) >> k clamped to 7 bits
  // ===========================================================================

  logic signed [NUM_LANE-1:0][NUM_AXIS-1:0][AXIS_BITS-1:0][LLR_W:0] shifted_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      for (int a = 0; a < NUM_AXIS; a++) begin
        for (int j = 0; j < AXIS_BITS; j++) begin
          logic signed [SHIFTED_W-1:0] value;
          value = $signed({fold_r[FOLD_STAGES][m][a][j], 1'b0}) >>> i_shift;
          if (value > SHIFTED_W'(63)) begin
            shifted_r[m][a][j] <= 7'sd63;
          end else if (value < -SHIFTED_W'(64)) begin
            shifted_r[m][a][j] <= -7'sd64;
          end else begin
            shifted_r[m][a][j] <= (LLR_W + 1)'(value);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 13: round half up and clamp to +-31
  // ===========================================================================

  llrs_t  llr_r;
  flags_t clamp_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_LANE; m++) begin
      for (int a = 0; a < NUM_AXIS; a++) begin
        for (int j = 0; j < AXIS_BITS; j++) begin
          logic signed [LLR_W+1:0] half;
          logic signed [  LLR_W:0] rounded;
          logic                    keep;
          half    = (LLR_W + 2)'($signed(shifted_r[m][a][j])) + (LLR_W + 2)'(1);
          rounded = (LLR_W + 1)'(half >>> 1);
          keep    = mask_r[11][m] && used[a][j];
          if (!keep) begin
            llr_r[m][a][j]   <= '0;
            clamp_r[m][a][j] <= 1'b0;
          end else if (rounded > (LLR_W + 1)'(LLR_MAX)) begin
            llr_r[m][a][j]   <= LLR_W'(LLR_MAX);
            clamp_r[m][a][j] <= 1'b1;
          end else if (rounded < -(LLR_W + 1)'(LLR_MAX)) begin
            llr_r[m][a][j]   <= -LLR_W'(LLR_MAX);
            clamp_r[m][a][j] <= 1'b1;
          end else begin
            llr_r[m][a][j]   <= LLR_W'(rounded);
            clamp_r[m][a][j] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 14: byte order of the beat
  // ===========================================================================

  logic [BEAT_BYTES-1:0][7:0] bytes;
  logic [           5:0]      beat_bits;
  logic [           3:0]      beat_words;
  logic [           2:0]      lanes;

  always_comb begin
    bytes = '0;
    for (int m = 0; m < NUM_LANE; m++) begin
      for (int a = 0; a < NUM_AXIS; a++) begin
        for (int j = 0; j < AXIS_BITS; j++) begin
          int position;
          case (i_modulation)
            3'd0:    position = m;
            3'd1:    position = 2 * m + a;
            3'd2:    position = 4 * m + 2 * a + j;
            3'd3:    position = 6 * m + 3 * a + j;
            default: position = 8 * m + 4 * a + j;
          endcase
          if (used[a][j]) begin
            bytes[position] = 8'(llr_r[m][a][j]);
          end
        end
      end
    end

    case (mask_r[12])
      4'b0001: lanes = 3'd1;
      4'b0011: lanes = 3'd2;
      4'b0111: lanes = 3'd3;
      default: lanes = 3'd4;
    endcase
    beat_bits  = 6'(lanes) * 6'(symbol_bits);
    beat_words = 4'((beat_bits + 6'd3) >> 2);
  end

  logic [BEAT_WORDS-1:0][CWORD_W-1:0] words_r;
  logic [           3:0]              words_count_r;
  logic [BEAT_BYTES-1:0]              events_r;

  always_ff @(posedge i_clk) begin
    words_r       <= bytes;
    words_count_r <= beat_words;
    events_r      <= valid_r[12] ? clamp_r : '0;
  end

  assign o_events = events_r & {BEAT_BYTES{valid_r[13]}};

  // ===========================================================================
  // Packer
  // ===========================================================================

  logic [PACK_WORDS-1:0][CWORD_W-1:0] buf_r;
  logic [   PACK_CW-1:0]              count_r;
  logic                               flush_r;

  logic [PACK_WORDS-1:0][CWORD_W-1:0] combined;
  logic [   PACK_CW-1:0]              total;
  logic                               ending;
  logic                               emit;

  always_comb begin
    total = count_r + (valid_r[13] ? words_count_r : '0);
    for (int i = 0; i < PACK_WORDS; i++) begin
      combined[i] = buf_r[i];
      if (PACK_CW'(i) >= count_r) begin
        combined[i] = '0;
        for (int w = 0; w < BEAT_WORDS; w++) begin
          if (PACK_CW'(i) == count_r + PACK_CW'(w)) begin
            combined[i] = words_r[w];
          end
        end
      end
    end
    ending = flush_r || (valid_r[13] && last_r[13]);
    emit   = (total >= PACK_CW'(NUM_LANE)) || (ending && total != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_job_start) begin
      count_r <= '0;
      flush_r <= 1'b0;
      o_push  <= 1'b0;
    end else begin
      o_push <= emit;
      if (emit) begin
        count_r <= (total >= PACK_CW'(NUM_LANE)) ? total - PACK_CW'(NUM_LANE) : '0;
        flush_r <= ending && (total > PACK_CW'(NUM_LANE));
      end else begin
        count_r <= total;
        flush_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      buf_r <= {{NUM_LANE{32'd0}}, combined[PACK_WORDS-1:NUM_LANE]};
    end else begin
      buf_r <= combined;
    end
    o_entry.data <= combined[NUM_LANE-1:0];
    o_entry.mask <= (total >= PACK_CW'(NUM_LANE)) ? 4'b1111 : 4'((5'd1 << total[2:0]) - 5'd1);
  end

  assign o_busy = (|valid_r) || (count_r != '0) || flush_r || o_push;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_packer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total <= PACK_CW'(PACK_WORDS - 1));

  a_no_input_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> !valid_r[13]);

endmodule
