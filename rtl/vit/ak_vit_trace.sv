// =============================================================================
// ak_vit_trace.sv : survivor memory, traceback and output packing
// =============================================================================

module ak_vit_trace
  import ak_pkg::*;
  import ak_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job set-up, positions relative to the first undecoded step
    input logic               i_init,
    input logic [UNDEC_W-1:0] i_undec,
    input logic [  REL_W-1:0] i_end,
    input logic               i_last,
    input logic               i_trunc,
    input logic [COUNT_W-1:0] i_out_words,
    input logic [        1:0] i_carry_bytes,
    input logic               i_run,
    input logic               i_restore_done,
    input logic               i_out_enable,

    // Decoder
    input  logic                 i_acs_step,
    output logic                 o_acs_hold,
    input  logic                 i_row_valid,
    input  logic [NUM_STATE-1:0] i_row,
    input  logic [PM_FLAT_W-1:0] i_pm,

    // Restored survivors (state area beats 1 to 4 and 11 to 30)
    input  logic               i_rs_valid,
    input  logic [SBEAT_W-1:0] i_rs_beat,
    input  logic [ BEAT_W-1:0] i_rs_data,
    output logic               o_rs_stall,

    // Saved survivors
    input  logic               i_save_start,
    input  logic [SBEAT_W-1:0] i_save_beat,
    input  logic               i_save_take,
    output logic [ BEAT_W-1:0] o_save_data,

    // Output words
    output logic                             o_wr_valid,
    output logic [NUM_LANE-1:0]              o_wr_mask,
    output logic [NUM_LANE-1:0][CWORD_W-1:0] o_wr_data,
    input  logic                             i_wr_ready,

    // Status
    output logic               o_done,
    output logic [  REL_W-1:0] o_nout,
    output logic [STATE_W-1:0] o_end_state,
    output logic [UNDEC_W-1:0] o_undec
);

  typedef enum logic [2:0] {
    FIN_IDLE  = 3'd0,
    FIN_PART  = 3'd1,
    FIN_WORDS = 3'd2,
    FIN_WAIT  = 3'd3,
    FIN_DONE  = 3'd4
  } fin_e;

  // Bit of a row at a state, the oldest state bit selecting first so that
  // the bit just traced back arrives at the last mux level
  function automatic logic row_bit(input logic [NUM_STATE-1:0] row, input logic [STATE_W-1:0] s);
    logic [31:0] l5;
    logic [15:0] l4;
    logic [ 7:0] l3;
    logic [ 3:0] l2;
    logic [ 1:0] l1;
    l5 = s[5] ? row[63:32] : row[31:0];
    l4 = s[4] ? l5[31:16] : l5[15:0];
    l3 = s[3] ? l4[15:8] : l4[7:0];
    l2 = s[2] ? l3[7:4] : l3[3:0];
    l1 = s[1] ? l2[3:2] : l2[1:0];
    return s[0] ? l1[1] : l1[0];
  endfunction

  // ===========================================================================
  // Job registers
  // ===========================================================================

  logic [  REL_W-1:0] end_r;
  logic               last_r;
  logic               trunc_r;
  logic [UNDEC_W-4:0] undec_words_r;
  logic [ RELW_W-1:0] end_word;
  logic [ RELW_W-1:0] limit;

  assign end_word = end_r[REL_W-1:3];
  assign limit    = last_r ? RELW_W'((end_r - 1'b1) >> 3) : end_word;

  always_ff @(posedge i_clk) begin
    if (i_init) begin
      end_r <= i_end;
      last_r <= i_last;
      trunc_r <= i_trunc;
      undec_words_r <= i_undec[UNDEC_W-1:3];
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [ REL_W-1:0] acs_count_r;
  logic [ REL_W-1:0] rows_r;
  logic [RELW_W-1:0] ram_words_r;
  logic [RELW_W-1:0] best_words_r;
  logic [RELW_W-1:0] k_issue_r;
  logic [RELW_W-1:0] k_done_r;
  logic [       5:0] beats_r;

  assign o_acs_hold = (RELW_W'(acs_count_r >> 3) - k_done_r) >= RELW_W'(RING_AHEAD);

  // ===========================================================================
  // Assembly word and survivor memory
  // ===========================================================================

  logic [ SURV_W-1:0] asm_r;
  logic               wr_pend_r;
  logic [SURV_AW-1:0] wr_addr_r;
  logic [ SURV_W-1:0] rs_word_r;
  logic               rs_pend_r;
  logic [SURV_AW-1:0] rs_addr_r;

  logic               ram_ce;
  logic               ram_we;
  logic [SURV_AW-1:0] ram_addr;
  logic [ SURV_W-1:0] ram_wdata;
  logic [ SURV_W-1:0] ram_rdata;
  logic [ SURV_W-1:0] surv_word_r;
  logic               ram_free;
  logic               rd_issue;
  logic [SURV_AW-1:0] rd_addr;
  logic               save_read;
  logic [SURV_AW-1:0] save_addr;

  assign ram_free = !wr_pend_r && !rs_pend_r;

  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = rd_addr;
    ram_wdata = asm_r;
    if (wr_pend_r) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wr_addr_r;
    end else if (rs_pend_r) begin
      ram_ce    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = rs_addr_r;
      ram_wdata = rs_word_r;
    end else if (rd_issue) begin
      ram_ce = 1'b1;
    end else if (save_read) begin
      ram_ce   = 1'b1;
      ram_addr = save_addr;
    end
  end

  // Eight RAMs of one step each, side by side on one address
  for (genvar h = 0; h < SURV_SPLIT; h++) begin : g_surv
    ak_ram_sp #(
        .DEPTH(SURV_RAM_DEPTH),
        .WIDTH(SURV_W / SURV_SPLIT)
    ) u_surv (
        .i_clk  (i_clk),
        .i_ce   (ram_ce),
        .i_we   (ram_we),
        .i_addr (SURV_RAM_AW'(ram_addr)),
        .i_wdata(ram_wdata[h*SURV_W/SURV_SPLIT+:SURV_W/SURV_SPLIT]),
        .o_rdata(ram_rdata[h*SURV_W/SURV_SPLIT+:SURV_W/SURV_SPLIT])
    );
  end

  // Restored slot beats: slot i holds word (undec / 8) - 1 - i
  logic [SBEAT_W-1:0] rs_index;
  logic [SBEAT_W-3:0] rs_slot;
  logic [        1:0] rs_quarter;

  assign rs_index   = i_rs_beat - SBEAT_W'(SB_SLOTS);
  assign rs_slot    = rs_index[SBEAT_W-1:2];
  assign rs_quarter = rs_index[1:0];
  assign o_rs_stall = rs_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pend_r <= 1'b0;
      rs_pend_r <= 1'b0;
    end else begin
      wr_pend_r <= i_row_valid && (rows_r[2:0] == 3'd7);
      if (rs_pend_r && !wr_pend_r) begin
        rs_pend_r <= 1'b0;
      end else if (i_rs_valid && i_rs_beat >= SBEAT_W'(SB_SLOTS) && rs_quarter == 2'd3
                   && rs_slot < undec_words_r) begin
        rs_pend_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      asm_r[NUM_STATE*rows_r[2:0]+:NUM_STATE] <= i_row;
      wr_addr_r <= SURV_AW'(rows_r >> 3);
    end else if (i_rs_valid && i_rs_beat >= SBEAT_W'(SB_PART) && i_rs_beat < SBEAT_W'(SB_PM)) begin
      asm_r[BEAT_W*2'(i_rs_beat-SBEAT_W'(SB_PART))+:BEAT_W] <= i_rs_data;
    end
    if (i_rs_valid && i_rs_beat >= SBEAT_W'(SB_SLOTS)) begin
      rs_word_r[BEAT_W*rs_quarter+:BEAT_W] <= i_rs_data;
      rs_addr_r <= SURV_AW'(undec_words_r) - 1'b1 - SURV_AW'(rs_slot);
    end
  end

  // ===========================================================================
  // Best states
  // ===========================================================================

  typedef struct packed {
    logic              boundary;
    logic              last;
    logic [RELW_W-1:0] word;
  } best_tag_t;

  best_tag_t               tree_tag;
  logic                    tree_valid;
  best_tag_t               tree_out_tag;
  logic      [STATE_W-1:0] tree_state;
  logic      [  REL_W-1:0] rows_after;

  assign rows_after        = rows_r + 1'b1;
  assign tree_tag.boundary = rows_after[2:0] == 3'd0;
  assign tree_tag.last     = rows_after == end_r;
  assign tree_tag.word     = rows_after[REL_W-1:3];

  ak_vit_best #(
      .TAG_W($bits(best_tag_t))
  ) u_best (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_valid),
      .i_tag  (tree_tag),
      .i_pm   (i_pm),
      .o_valid(tree_valid),
      .o_tag  (tree_out_tag),
      .o_state(tree_state)
  );

  logic [SURV_DEPTH-1:0][STATE_W-1:0] best_r;
  logic [   STATE_W-1:0]              best_end_r;
  logic                               best_end_valid_r;

  always_ff @(posedge i_clk) begin
    if (tree_valid && tree_out_tag.boundary) begin
      best_r[SURV_AW'(tree_out_tag.word)] <= tree_state;
    end
    if (tree_valid && tree_out_tag.last) begin
      best_end_r <= tree_state;
    end
  end

  // ===========================================================================
  // Traceback issue
  // ===========================================================================

  // Bits carried in from the previous job of the chain, held by the control
  // for the whole job
  logic [REL_W-1:0] carry_bits;

  assign carry_bits = REL_W'({i_carry_bytes, 3'd0});

  fin_e               fin_r;
  logic               seg_busy_r;
  logic [  POS_W-1:0] pos_r;
  logic [        2:0] part_r;
  logic [ RELW_W-1:0] fin_word_r;
  logic [STATE_W-1:0] sigma_r;

  // Read tags, one stage for the RAM and one for the output register
  logic               tag_valid_r;
  logic               tag_out_r;
  logic               tag_seg_end_r;
  logic               tag_fin_last_r;
  logic [        4:0] tag_word_r;
  logic               trace_valid_r;
  logic               trace_out_r;
  logic               trace_seg_end_r;
  logic               trace_fin_last_r;
  logic [        4:0] trace_byte_r;

  logic [   RELW_W:0] seg_ready_at;
  logic               room;
  logic               seg_ok;
  logic               slide_over;
  logic               decoded_all;
  logic               fin_go;
  logic [    REL_W:0] out_room;

  assign seg_ready_at = (RELW_W + 1)'(k_issue_r) + (RELW_W + 1)'(PASS_READS);
  assign out_room = (REL_W + 1)'({beats_r, 7'd0}) + (REL_W + 1)'(OUT_RING);
  assign room = (REL_W + 1)'({k_issue_r, 3'd0}) + (REL_W + 1)'(PASS_STEPS) + (REL_W + 1)'(carry_bits)
              <= out_room;
  assign seg_ok       = i_run && i_restore_done && (fin_r == FIN_IDLE)
                     && seg_ready_at <= (RELW_W + 1)'(ram_words_r)
                     && seg_ready_at <= (RELW_W + 1)'(best_words_r)
                     && seg_ready_at <= (RELW_W + 1)'(limit) && room;
  assign slide_over   = !seg_busy_r && !tag_valid_r && !trace_valid_r
                     && (seg_ready_at > (RELW_W + 1)'(limit))
                     && (rows_r == end_r) && !wr_pend_r && !rs_pend_r && i_restore_done
                     && best_end_valid_r;
  assign fin_go       = i_run && last_r && (fin_r == FIN_IDLE) && slide_over
                     && (beats_r >= 6'(({k_done_r, 3'd0} + carry_bits) >> 7));
  assign decoded_all = last_r ? (fin_r == FIN_DONE) : slide_over;

  always_comb begin
    rd_issue = 1'b0;
    rd_addr  = SURV_AW'(k_issue_r + RELW_W'(pos_r));
    if (i_run && ram_free) begin
      if (seg_busy_r || seg_ok) begin
        rd_issue = 1'b1;
        rd_addr  = seg_busy_r ? SURV_AW'(k_issue_r + RELW_W'(pos_r))
                              : SURV_AW'(k_issue_r + RELW_W'(PASS_READS - 1));
      end else if (fin_r == FIN_WORDS) begin
        rd_issue = 1'b1;
        rd_addr  = SURV_AW'(fin_word_r);
      end
    end
  end

  // ===========================================================================
  // Traceback of one survivor word
  // ===========================================================================

  logic [STATE_W-1:0] chain_in;
  logic [STATE_W-1:0] chain_out;
  logic [        7:0] chain_bits;

  assign chain_in = sigma_r;

  // The RAM output is valid only in the cycle after a read. The traceback
  // takes its word then, and the save keeps its word here for four beats.
  logic save_fresh_r;

  always_ff @(posedge i_clk) begin
    if (tag_valid_r || save_fresh_r) begin
      surv_word_r <= ram_rdata;
    end
  end

  always_comb begin
    logic [STATE_W-1:0] state;
    state = chain_in;
    for (int j = SEG_STEPS - 1; j >= 0; j--) begin
      chain_bits[j] = state[5];
      state = {state[4:0], row_bit(surv_word_r[NUM_STATE*j+:NUM_STATE], state)};
    end
    chain_out = state;
  end

  // Single step of the partial word in the final traceback
  logic part_bit;

  assign part_bit = row_bit(asm_r[NUM_STATE*part_r+:NUM_STATE], sigma_r);

  // ===========================================================================
  // Output ring
  // ===========================================================================

  // Carried output word of the restored header beat
  logic [CWORD_W-1:0] carry_in_r;

  always_ff @(posedge i_clk) begin
    if (i_rs_valid && i_rs_beat == SBEAT_W'(SB_HEADER)) begin
      carry_in_r <= i_rs_data[2*CWORD_W+:CWORD_W];
    end
  end

  logic [OUT_RING-1:0] out_r;
  logic [         5:0] out_beats;
  logic                beat_ready;
  logic                beat_take;
  logic [         7:0] part_pos;

  assign out_beats = 6'((i_out_words + COUNT_W'(3)) >> 2);
  assign beat_ready = ({beats_r, 7'd0} + REL_W'(128) <= {k_done_r, 3'd0} + carry_bits) || decoded_all;
  assign o_wr_valid = i_out_enable && (beats_r < out_beats) && beat_ready;
  assign beat_take = o_wr_valid && i_wr_ready;
  assign part_pos = {end_word[4:0], part_r} + 8'({i_carry_bytes, 3'd0});

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      o_wr_data[m] = out_r[BEAT_W*beats_r[0]+CWORD_W*m+:CWORD_W];
      o_wr_mask[m] = COUNT_W'({beats_r, 2'(m)}) < i_out_words;
    end
  end

  // ===========================================================================
  // Sequencing registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acs_count_r      <= '0;
      rows_r           <= '0;
      ram_words_r      <= '0;
      best_words_r     <= '0;
      best_end_valid_r <= 1'b0;
      k_issue_r        <= '0;
      k_done_r         <= '0;
      beats_r          <= '0;
      fin_r            <= FIN_IDLE;
      seg_busy_r       <= 1'b0;
      pos_r            <= '0;
      tag_valid_r      <= 1'b0;
      trace_valid_r    <= 1'b0;
    end else if (i_init) begin
      acs_count_r      <= REL_W'(i_undec);
      rows_r           <= REL_W'(i_undec);
      ram_words_r      <= RELW_W'(i_undec >> 3);
      best_words_r     <= RELW_W'(i_undec >> 3);
      best_end_valid_r <= 1'b0;
      k_issue_r        <= '0;
      k_done_r         <= '0;
      beats_r          <= '0;
      fin_r            <= FIN_IDLE;
      seg_busy_r       <= 1'b0;
      pos_r            <= '0;
      tag_valid_r      <= 1'b0;
      trace_valid_r    <= 1'b0;
    end else begin
      if (i_acs_step) begin
        acs_count_r <= acs_count_r + 1'b1;
      end
      if (i_row_valid) begin
        rows_r <= rows_after;
      end
      if (wr_pend_r) begin
        ram_words_r <= ram_words_r + 1'b1;
      end
      if (tree_valid && tree_out_tag.boundary) begin
        best_words_r <= tree_out_tag.word;
      end
      if (tree_valid && tree_out_tag.last) begin
        best_end_valid_r <= 1'b1;
      end
      if (beat_take) begin
        beats_r <= beats_r + 1'b1;
      end

      // Sliding passes: the last PASS_WORDS reads of a pass release bits
      tag_valid_r    <= rd_issue;
      tag_out_r      <= 1'b0;
      tag_seg_end_r  <= 1'b0;
      tag_fin_last_r <= 1'b0;
      tag_word_r     <= k_issue_r[4:0] + 5'(pos_r) + 5'(i_carry_bytes);
      if (rd_issue && fin_r != FIN_WORDS) begin
        if (!seg_busy_r) begin
          seg_busy_r <= 1'b1;
          pos_r      <= POS_W'(PASS_READS - 2);
        end else begin
          tag_out_r <= pos_r < POS_W'(PASS_WORDS);
          if (pos_r == '0) begin
            tag_seg_end_r <= 1'b1;
            seg_busy_r    <= 1'b0;
            k_issue_r     <= k_issue_r + RELW_W'(PASS_WORDS);
          end else begin
            pos_r <= pos_r - 1'b1;
          end
        end
      end

      trace_valid_r    <= tag_valid_r;
      trace_out_r      <= tag_out_r;
      trace_seg_end_r  <= tag_seg_end_r;
      trace_fin_last_r <= tag_fin_last_r;
      trace_byte_r     <= tag_word_r;
      if (trace_seg_end_r) begin
        k_done_r <= k_done_r + RELW_W'(PASS_WORDS);
      end

      // Final traceback
      case (fin_r)
        FIN_IDLE: begin
          if (fin_go) begin
            part_r     <= end_r[2:0] - 1'b1;
            fin_word_r <= end_word - 1'b1;
            if (end_r[2:0] != '0) begin
              fin_r <= FIN_PART;
            end else if (end_word != k_issue_r) begin
              fin_r <= FIN_WORDS;
            end else begin
              fin_r <= FIN_DONE;
            end
          end
        end
        FIN_PART: begin
          part_r <= part_r - 1'b1;
          if (part_r == '0) begin
            fin_r <= (end_word != k_issue_r) ? FIN_WORDS : FIN_DONE;
          end
        end
        FIN_WORDS: begin
          if (rd_issue) begin
            tag_out_r  <= 1'b1;
            tag_word_r <= fin_word_r[4:0] + 5'(i_carry_bytes);
            fin_word_r <= fin_word_r - 1'b1;
            if (fin_word_r == k_issue_r) begin
              tag_fin_last_r <= 1'b1;
              fin_r          <= FIN_WAIT;
            end
          end
        end
        FIN_WAIT: begin
          if (trace_fin_last_r) begin
            fin_r <= FIN_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // A pass's start state goes into the traceback state in the cycle after
  // its first read, in place of the previous pass's last result, which no
  // later word needs. The traceback then starts from a register alone.
  logic               seg_start;
  logic               seg_start_r;
  logic [STATE_W-1:0] seg_best_r;

  assign seg_start = rd_issue && (fin_r != FIN_WORDS) && !seg_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_start_r <= 1'b0;
    end else begin
      seg_start_r <= seg_start && !i_init;
    end
    if (seg_start) begin
      seg_best_r <= best_r[SURV_AW'(k_issue_r+RELW_W'(PASS_READS))];
    end
  end

  // Traceback state and the output ring
  always_ff @(posedge i_clk) begin
    if (fin_r == FIN_IDLE && fin_go) begin
      sigma_r <= trunc_r ? best_end_r : '0;
    end else if (fin_r == FIN_PART) begin
      sigma_r <= {sigma_r[4:0], part_bit};
    end else if (seg_start_r) begin
      sigma_r <= seg_best_r;
    end else if (trace_valid_r) begin
      sigma_r <= chain_out;
    end

    if (i_init) begin
      out_r <= OUT_RING'(low_bytes(carry_in_r, i_carry_bytes));
    end else begin
      if (beat_take && beats_r + 1'b1 != out_beats) begin
        out_r[BEAT_W*beats_r[0]+:BEAT_W] <= '0;
      end
      if (trace_valid_r && trace_out_r) begin
        out_r[SEG_STEPS*trace_byte_r+:SEG_STEPS] <= chain_bits;
      end
      if (fin_r == FIN_PART) begin
        out_r[part_pos] <= sigma_r[5];
      end
    end
  end

  // ===========================================================================
  // Save
  // ===========================================================================

  logic [SBEAT_W-1:0] save_index;
  logic [SBEAT_W-3:0] save_slot;
  logic [ RELW_W-1:0] full_words;
  logic [ SURV_W-1:0] part_masked;

  assign save_index = i_save_beat - SBEAT_W'(SB_SLOTS);
  assign save_slot  = save_index[SBEAT_W-1:2];
  assign full_words = end_word - k_done_r;

  always_comb begin
    for (int r = 0; r < SEG_STEPS; r++) begin
      part_masked[NUM_STATE*r+:NUM_STATE] = (3'(r) < end_r[2:0]) ? asm_r[NUM_STATE*r+:NUM_STATE] : '0;
    end
  end

  // The slot after the one being sent is read when its last beat is taken
  always_comb begin
    save_read = 1'b0;
    save_addr = SURV_AW'(end_word - 1'b1);
    if (i_save_start) begin
      save_read = 1'b1;
    end else if (i_save_take && i_save_beat >= SBEAT_W'(SB_SLOTS) && save_index[1:0] == 2'd3) begin
      save_read = 1'b1;
      save_addr = SURV_AW'(end_word - RELW_W'(2) - RELW_W'(save_slot));
    end
  end

  logic [SURV_W-1:0] save_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      save_fresh_r <= 1'b0;
    end else begin
      save_fresh_r <= save_read;
    end
  end

  assign save_word = save_fresh_r ? ram_rdata : surv_word_r;

  // The word after the last one written holds the bits carried to the next job
  logic [        1:0] carry_out_bytes;
  logic [CWORD_W-1:0] carry_out;

  assign carry_out_bytes = i_carry_bytes + k_done_r[1:0];
  assign carry_out = low_bytes(out_r[CWORD_W*i_out_words[2:0]+:CWORD_W], carry_out_bytes);

  always_comb begin
    o_save_data = '0;
    if (i_save_beat == SBEAT_W'(SB_HEADER)) begin
      o_save_data[2*CWORD_W+:CWORD_W] = carry_out;
    end else if (i_save_beat >= SBEAT_W'(SB_PART) && i_save_beat < SBEAT_W'(SB_PM)) begin
      o_save_data = part_masked[BEAT_W*2'(i_save_beat-SBEAT_W'(SB_PART))+:BEAT_W];
    end else if (i_save_beat >= SBEAT_W'(SB_SLOTS) && RELW_W'(save_slot) < full_words) begin
      o_save_data = save_word[BEAT_W*save_index[1:0]+:BEAT_W];
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  assign o_done      = decoded_all && (beats_r == out_beats);
  assign o_nout      = last_r ? end_r : {k_done_r, 3'd0};
  assign o_end_state = (last_r && !trunc_r) ? '0 : best_end_r;
  assign o_undec     = UNDEC_W'(end_r - {k_done_r, 3'd0});

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ring_guard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_pend_r |-> (ram_words_r - k_done_r < RELW_W'(SURV_DEPTH)));

  a_no_read_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_issue && (wr_pend_r || rs_pend_r)));

  a_save_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    save_read |-> !rd_issue && !wr_pend_r && !rs_pend_r);

  a_save_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_save_take && i_save_beat >= SBEAT_W'(SB_SLOTS) && RELW_W'(save_slot) < full_words
    |-> !$isunknown(
      o_save_data
  ));

  a_undec_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done && !last_r |-> o_undec <= UNDEC_W'(MAX_UNDEC));

endmodule
