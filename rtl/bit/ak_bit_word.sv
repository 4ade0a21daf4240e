// =============================================================================
// ak_bit_word.sv : descrambler, CRC, pack and unpack word path
// =============================================================================

module ak_bit_word
  import ak_pkg::*;
  import ak_bit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Job
    input logic                              i_prep,
    input logic                              i_run_start,
    input logic                              i_go,
    input logic    [     OP_W-1:0]           i_op,
    input logic    [NUM_PARAM-1:0][XLEN-1:0] i_param,
    input counts_t                           i_counts,

    // IN read beats
    input  logic   i_in_valid,
    input  wbeat_t i_in_data,
    output logic   o_in_ready,

    // Output beats
    input  logic   i_space,
    output logic   o_push,
    output obeat_t o_beat,

    // Status
    output logic                 o_done,
    output logic [1:0][XLEN-1:0] o_result
);

  typedef enum logic [1:0] {
    GEN_WAIT  = 2'd0,
    GEN_PRIME = 2'd1,
    GEN_READY = 2'd2
  } gen_e;

  // ===========================================================================
  // Job fields
  // ===========================================================================

  logic [15:0] length;
  logic        recover;
  logic [ 5:0] width;
  logic        refin;
  logic        refout;
  logic [ 2:0] select;
  logic [ 4:0] magnitude;
  logic        op_scramble;
  logic        op_crc;
  logic        op_pack;
  logic        op_unpack;

  assign length      = i_param[0][15:0];
  assign recover     = i_param[0][16];
  assign width       = i_param[0][21:16];
  assign refin       = i_param[0][22];
  assign refout      = i_param[0][23];
  assign select      = i_param[0][18:16];
  assign magnitude   = i_param[0][20:16];
  assign op_scramble = i_op == BIT_OP_DESCRAMBLE;
  assign op_crc      = i_op == BIT_OP_CRC;
  assign op_pack     = i_op == BIT_OP_PACK;
  assign op_unpack   = i_op == BIT_OP_UNPACK;

  // ===========================================================================
  // Setup: degree, width masks and the matrix base
  // ===========================================================================

  logic        active_r;
  logic        build_r;
  logic [31:0] base_r;
  logic [ 5:0] degree_r;
  logic [31:0] degree_mask_r;
  logic [ 4:0] degree_shift_r;
  logic [31:0] width_mask_r;
  logic [ 4:0] width_shift_r;
  logic [ 4:0] tail_r;

  logic [ 5:0] degree;
  logic [31:0] degree_mask;
  logic [31:0] width_mask;
  logic [ 4:0] width_shift;

  always_comb begin
    degree = '0;
    for (int b = 0; b < 32; b++) begin
      if (i_param[1][b]) begin
        degree = 6'(b + 1);
      end
    end
  end

  assign degree_mask = (degree >= 6'd32) ? '1 : ((32'd1 << degree[4:0]) - 32'd1);
  assign width_mask  = (width >= 6'd32) ? '1 : ((32'd1 << width[4:0]) - 32'd1);
  assign width_shift = 5'(6'd32 - width);

  // ===========================================================================
  // Matrix engine
  // ===========================================================================

  logic        mat_ready;
  logic [31:0] row_vec;
  logic [31:0] row_out;
  logic [31:0] col_vec;
  logic [31:0] col_out;

  ak_bit_lfsr u_lfsr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_build  (build_r),
      .i_base   (base_r),
      .o_ready  (mat_ready),
      .i_row_vec(row_vec),
      .o_row_out(row_out),
      .i_col_vec(col_vec),
      .o_col_out(col_out)
  );

  // ===========================================================================
  // Input beat
  // ===========================================================================

  logic                ib_valid_r;
  wbeat_t              ib_r;
  logic   [WCNT_W-1:0] in_left_r;
  logic   [       1:0] word_r;
  logic   [       2:0] part_r;
  logic   [WCNT_W-1:0] words_done_r;
  logic   [      16:0] items_left_r;
  logic   [       2:0] slot_r;
  logic                finish_r;
  logic                done_r;

  logic   [  XLEN-1:0] in_word;
  logic                step;
  logic                consume;
  logic                in_take;

  assign in_word = ib_r[word_r];

  // ===========================================================================
  // Descrambler sequence
  // ===========================================================================

  gen_e        gen_r;
  logic [31:0] v_prev_r;
  logic [31:0] v_cur_r;
  logic [31:0] v_next_r;
  logic [31:0] seed_r;
  logic [31:0] seed;
  logic [63:0] window;
  logic [31:0] sequence_word;

  assign seed          = (recover ? ib_r[0] : i_param[2]) & degree_mask_r;
  assign window        = {v_next_r, v_cur_r} >> degree_shift_r;
  assign sequence_word = window[31:0];
  assign row_vec       = (gen_r == GEN_PRIME) ? v_cur_r : v_next_r;

  // ===========================================================================
  // CRC register
  // ===========================================================================

  logic [      31:0] crc_r;
  logic [      31:0] rx_low_r;
  logic [      31:0] rx_high_r;
  logic [      31:0] feed;
  logic              partial;
  logic [      31:0] crc_next;
  logic [WCNT_W-1:0] msg_words;
  logic [WCNT_W-1:0] rx_word;

  assign msg_words = WCNT_W'((17'(length) + 17'd31) >> 5);
  assign rx_word = WCNT_W'(length >> 5);
  assign feed = refin ? reverse32(
      in_word
  ) : {in_word[7:0], in_word[15:8], in_word[23:16], in_word[31:24]};
  assign partial = (words_done_r == msg_words - 1'b1) && (tail_r != '0);
  assign col_vec = (crc_r ^ feed) >> (partial ? 5'(6'd32 - 6'(tail_r)) : 5'd0);
  assign crc_next = (partial ? (crc_r << tail_r) : 32'd0) ^ col_out;

  // ===========================================================================
  // Steps
  // ===========================================================================

  logic   [         31:0]      out_word;
  logic   [         15:0]      pack_bits;
  logic   [          4:0]      beat_items;
  logic   [BEAT_LLRS-1:0][7:0] unpack_bytes;
  wbeat_t                      ob_r;
  wbeat_t                      ob_merged;
  logic   [          7:0]      bits_used;

  always_comb begin
    step    = 1'b0;
    consume = 1'b0;
    if (active_r && !finish_r && ib_valid_r && i_go) begin
      if (op_scramble) begin
        step    = (gen_r == GEN_READY) && i_space;
        consume = step && ((word_r == 2'd3) || (words_done_r + 1'b1 == i_counts.in_words));
      end else if (op_crc) begin
        step    = mat_ready;
        consume = step && ((word_r == 2'd3) || (words_done_r + 1'b1 == i_counts.in_words));
      end else if (op_pack) begin
        step    = i_space;
        consume = step;
      end else if (op_unpack) begin
        step    = i_space;
        consume = step && ((part_r == 3'd7) || (items_left_r <= 17'd16));
      end
    end
  end

  logic in_want;

  assign in_want    = active_r && i_go && (in_left_r != '0) && (!ib_valid_r || consume);
  assign in_take    = in_want && i_in_valid;
  assign o_in_ready = in_want;

  // Items of this step: bytes for PACK, bits for UNPACK
  assign beat_items = (items_left_r >= 17'd16) ? 5'd16 : 5'(items_left_r);

  always_comb begin
    for (int lane = 0; lane < BEAT_LLRS; lane++) begin
      logic [7:0] source;
      logic       bit_value;
      source          = ib_r[lane/4][8*(lane%4)+:8];
      pack_bits[lane] = (5'(lane) < beat_items) && source[select];
      bit_value       = in_word[16*part_r[0]+lane];
      if (5'(lane) >= beat_items) begin
        unpack_bytes[lane] = '0;
      end else if (bit_value) begin
        unpack_bytes[lane] = 8'd0 - {3'b000, magnitude};
      end else begin
        unpack_bytes[lane] = 8'(magnitude);
      end
    end
  end

  // Descrambled word, with bits past the length cleared
  always_comb begin
    out_word = in_word ^ sequence_word;
    if ((words_done_r + 1'b1 == i_counts.in_words) && (tail_r != '0)) begin
      out_word = out_word & ((32'd1 << tail_r) - 32'd1);
    end
  end

  always_comb begin
    ob_merged = ob_r;
    bits_used = '0;
    o_push    = 1'b0;
    o_beat    = '0;
    if (op_scramble) begin
      ob_merged[words_done_r[1:0]] = out_word;
      o_push = step && ((words_done_r[1:0] == 2'd3) || (words_done_r + 1'b1 == i_counts.in_words));
      o_beat.data = ob_merged;
      for (int w = 0; w < NUM_LANE; w++) begin
        o_beat.mask[w] = 2'(w) <= words_done_r[1:0];
      end
    end else if (op_pack) begin
      ob_merged[slot_r[2:1]][16*slot_r[0]+:16] = pack_bits;
      bits_used = 8'(16 * slot_r) + 8'(beat_items);
      o_push = step && ((slot_r == 3'd7) || (items_left_r <= 17'd16));
      o_beat.data = ob_merged;
      for (int w = 0; w < NUM_LANE; w++) begin
        o_beat.mask[w] = 8'(32 * w) < bits_used;
      end
    end else if (op_unpack) begin
      o_push = step;
      for (int lane = 0; lane < BEAT_LLRS; lane++) begin
        o_beat.data[lane/4][8*(lane%4)+:8] = unpack_bytes[lane];
      end
      for (int w = 0; w < NUM_LANE; w++) begin
        o_beat.mask[w] = 5'(4 * w) < beat_items;
      end
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  logic [63:0] follow_window;
  logic [ 5:0] follow_shift;
  logic [31:0] crc_value;
  logic [31:0] received;
  logic [63:0] rx_window;

  assign follow_window = (tail_r == '0) ? {v_next_r, v_cur_r} : {v_cur_r, v_prev_r};
  assign follow_shift = 6'(tail_r) + 6'(degree_shift_r);
  assign crc_value = ((refout ? reverse32(
      crc_r
  ) : (crc_r >> width_shift_r)) ^ i_param[3]) & width_mask_r;
  assign rx_window = {rx_high_r, rx_low_r} >> tail_r;
  assign received = rx_window[31:0] & width_mask_r;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r   <= 1'b0;
      build_r    <= 1'b0;
      ib_valid_r <= 1'b0;
      gen_r      <= GEN_WAIT;
      finish_r   <= 1'b0;
      done_r     <= 1'b0;
    end else begin
      build_r <= i_prep && (op_scramble || op_crc);

      if (i_run_start) begin
        active_r <= op_scramble || op_crc || op_pack || op_unpack;
        finish_r <= 1'b0;
        done_r   <= 1'b0;
        gen_r    <= GEN_WAIT;
      end

      if (in_take) begin
        ib_valid_r <= 1'b1;
      end else if (consume) begin
        ib_valid_r <= 1'b0;
      end

      // Sequence windows
      case (gen_r)
        GEN_WAIT: begin
          if (active_r && op_scramble && mat_ready && (!recover || ib_valid_r)) begin
            gen_r <= GEN_PRIME;
          end
        end
        GEN_PRIME: gen_r <= GEN_READY;
        default:   ;
      endcase

      // Last step, then one cycle to form the results
      if (step && (op_scramble || op_crc) && (words_done_r + 1'b1 == i_counts.in_words)) begin
        finish_r <= 1'b1;
      end
      if (step && (op_pack || op_unpack) && (items_left_r <= 17'd16)) begin
        finish_r <= 1'b1;
      end
      if (finish_r) begin
        done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r         <= '0;
      degree_r       <= '0;
      degree_mask_r  <= '0;
      degree_shift_r <= '0;
      width_mask_r   <= '0;
      width_shift_r  <= '0;
      tail_r         <= '0;
      ib_r           <= '0;
      in_left_r      <= '0;
      word_r         <= '0;
      part_r         <= '0;
      words_done_r   <= '0;
      items_left_r   <= '0;
      slot_r         <= '0;
      v_prev_r       <= '0;
      v_cur_r        <= '0;
      v_next_r       <= '0;
      seed_r         <= '0;
      crc_r          <= '0;
      rx_low_r       <= '0;
      rx_high_r      <= '0;
      ob_r           <= '0;
      o_result       <= '0;
    end else begin
      if (i_prep) begin
        degree_r <= degree;
        degree_mask_r <= degree_mask;
        degree_shift_r <= 5'(6'd32 - degree);
        width_mask_r <= width_mask;
        width_shift_r <= width_shift;
        tail_r <= length[4:0];
        base_r <= op_crc ? ((i_param[1] & width_mask) << width_shift) : reverse32(i_param[1]);
        crc_r <= (i_param[2] & width_mask) << width_shift;
      end

      if (i_run_start) begin
        in_left_r    <= i_counts.in_words;
        word_r       <= '0;
        part_r       <= '0;
        words_done_r <= '0;
        items_left_r <= 17'(length);
        slot_r       <= '0;
        rx_low_r     <= '0;
        rx_high_r    <= '0;
        ob_r         <= '0;
        o_result     <= '0;
      end

      // Input beat, counted in words
      if (in_take) begin
        ib_r      <= i_in_data;
        in_left_r <= (in_left_r > WCNT_W'(NUM_LANE)) ? in_left_r - WCNT_W'(NUM_LANE) : '0;
        word_r    <= '0;
        part_r    <= '0;
      end

      if (gen_r == GEN_WAIT) begin
        v_cur_r <= seed << degree_shift_r;
        seed_r  <= seed;
      end
      if (gen_r == GEN_PRIME) begin
        v_next_r <= row_out;
      end

      if (step) begin
        if (op_scramble || op_crc) begin
          word_r       <= word_r + 1'b1;
          words_done_r <= words_done_r + 1'b1;
        end
        if (op_scramble) begin
          v_prev_r <= v_cur_r;
          v_cur_r  <= v_next_r;
          v_next_r <= row_out;
          ob_r     <= (words_done_r[1:0] == 2'd3) ? '0 : ob_merged;
        end
        if (op_crc) begin
          if (words_done_r < msg_words) begin
            crc_r <= crc_next;
          end
          if (words_done_r == rx_word) begin
            rx_low_r <= in_word;
          end
          if (words_done_r == rx_word + 1'b1) begin
            rx_high_r <= in_word;
          end
        end
        if (op_pack) begin
          slot_r       <= slot_r + 1'b1;
          items_left_r <= items_left_r - 17'(beat_items);
          ob_r         <= (slot_r == 3'd7) ? '0 : ob_merged;
        end
        if (op_unpack) begin
          part_r       <= part_r + 1'b1;
          items_left_r <= items_left_r - 17'(beat_items);
          if (part_r[0]) begin
            word_r <= word_r + 1'b1;
          end
        end
      end

      if (finish_r && !done_r) begin
        if (op_scramble) begin
          o_result[0] <= seed_r;
          o_result[1] <= 32'(follow_window >> follow_shift) & degree_mask_r;
        end else if (op_crc) begin
          o_result[0] <= crc_value;
          o_result[1] <= {31'd0, received == crc_value};
        end
      end
    end
  end

  assign o_done = done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_step_has_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) step |-> ib_valid_r);

  a_take_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    in_take |-> !ib_valid_r || consume);

  // Sampled i_rst_n keeps the start edge out of a one-cycle reset, which
  // disable iff misses when the reset is driven at the clock edge
  a_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rst_n && o_in_ready && !i_in_valid && i_go |=> o_in_ready || !i_go);

  logic unused;
  assign unused = ^{i_counts.llrs, i_counts.out_words, i_counts.tab_words, window[63:32],
                    rx_window[63:32]};

  a_degree_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    active_r && op_scramble |-> degree_r != '0);

endmodule
