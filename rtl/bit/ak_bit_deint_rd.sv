// =============================================================================
// ak_bit_deint_rd.sv : deinterleaver read runs and permutation table
// =============================================================================

module ak_bit_deint_rd
  import ak_pkg::*;
  import ak_bit_pkg::*;
  import ak_bit_deint_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Job
    input logic                              i_start,
    input logic   [LLR_CNT_W-1:0]            i_llrs,
    input logic   [    POS_W-1:0]            i_row_len,
    input shape_t                            i_shape,
    input logic   [          7:0][RUN_W-1:0] i_limit,
    input logic                              i_read,
    input logic                              i_go,
    input logic                              i_space,

    // TAB read beats
    input  logic   i_tab_valid,
    input  wbeat_t i_tab_data,
    output logic   o_tab_ready,

    // Lanes of a read run, two stages after it
    output logic                             o_valid,
    output logic [BEAT_LLRS-1:0]             o_lane_valid,
    output logic [BEAT_LLRS-1:0][LANE_W-1:0] o_lane_ram,
    output logic [BEAT_LLRS-1:0][RAM_AW-1:0] o_lane_addr,
    output logic [    RUN_W-1:0]             o_adv,
    output logic [   LANE_W-1:0]             o_lane,
    output logic                             o_zero,
    output logic                             o_end,
    output logic                             o_final,

    // Status
    output logic                 o_last,
    output logic [LLR_CNT_W-1:0] o_misses
);

  // ===========================================================================
  // Read run
  // ===========================================================================

  logic   [LLR_CNT_W-1:0] rd_left_r;
  logic   [   LANE_W-1:0] out_lane_r;
  logic   [    POS_W-1:0] row_left_r;
  logic   [    POS_W-1:0] u_r;
  logic   [    POS_W-1:0] rbase_r;
  logic   [   LANE_W-1:0] rowrot_r;
  logic   [LLR_CNT_W-1:0] misses_r;

  logic                   tb_valid_r;
  wbeat_t                 tb_r;
  logic   [          3:0] tb_count_r;
  logic   [          2:0] tb_entry_r;
  logic   [LLR_CNT_W-1:0] tab_left_r;

  logic                   rd_fire;
  logic   [    RUN_W-1:0] rd_len;
  logic   [    RUN_W-1:0] lane_room;
  logic   [         15:0] entry;
  logic                   entry_miss;
  logic                   tb_last;
  logic                   tab_take;

  assign lane_room = RUN_W'(BEAT_LLRS) - RUN_W'(out_lane_r);

  // Input position of the next output LLR in the INPUT layout
  logic [POS_W-1:0] k0;
  logic [POS_W-1:0] krow_r;
  logic [      2:0] rd_e0;
  logic [RUN_W-1:0] rd_limit;

  assign rd_e0 = u_r[2:0] & i_shape.esize_mask;

  // The position follows from the row start and the place in the row, so it
  // needs no update after the run length: group (u div E) of stride S, and
  // element u mod E within it
  assign k0 = krow_r + ((u_r >> i_shape.esize_log) * POS_W'(i_shape.stride)) + POS_W'(rd_e0);
  assign rd_limit = (i_shape.layout != LAYOUT_INPUT) ? RUN_W'(BEAT_LLRS)
                  : i_shape.diag ? RUN_W'(DIAG_RUN) : i_limit[rd_e0];

  always_comb begin
    rd_len = lane_room;
    if (POS_W'(rd_len) > row_left_r) begin
      rd_len = RUN_W'(row_left_r);
    end
    if (LLR_CNT_W'(rd_len) > rd_left_r) begin
      rd_len = RUN_W'(rd_left_r);
    end
    if (rd_len > rd_limit) begin
      rd_len = rd_limit;
    end
    if (i_shape.table_mode) begin
      rd_len = RUN_W'(1);
    end
  end

  assign entry      = tb_r[tb_entry_r[2:1]][16*tb_entry_r[0]+:16];
  assign entry_miss = entry >= 16'(i_llrs);
  assign tb_last    = 4'(tb_entry_r) + 4'd1 == tb_count_r;
  assign rd_fire    = i_read && i_go && i_space && (!i_shape.table_mode || tb_valid_r);
  assign o_last     = rd_fire && (LLR_CNT_W'(rd_len) == rd_left_r);
  logic tab_want;

  assign tab_want   = i_read && i_shape.table_mode && i_go && (tab_left_r != '0)
                   && (!tb_valid_r || (rd_fire && tb_last));
  assign tab_take = tab_want && i_tab_valid;
  assign o_tab_ready = tab_want;

  // ===========================================================================
  // Lanes of the run in p1, registered in pq
  // ===========================================================================

  logic                             p1_valid_r;
  logic [    RUN_W-1:0]             p1_len_r;
  logic [    RUN_W-1:0]             p1_adv_r;
  logic [   LANE_W-1:0]             p1_lane_r;
  logic [   LANE_W-1:0]             p1_b0_r;
  logic [    POS_W-1:0]             p1_u_r;
  logic [    POS_W-1:0]             p1_base_r;
  logic [    POS_W-1:0]             p1_k_r;
  logic [          2:0]             p1_e0_r;
  logic                             p1_end_r;
  logic                             p1_final_r;

  logic [BEAT_LLRS-1:0][LANE_W-1:0] rd_ram;
  logic [BEAT_LLRS-1:0][RAM_AW-1:0] rd_addr;

  always_comb begin
    for (int m = 0; m < BEAT_LLRS; m++) begin
      logic [OFF_W-1:0] offset;
      logic [POS_W-1:0] position;
      offset   = '0;
      position = '0;
      if (i_shape.layout == LAYOUT_INPUT && !i_shape.table_mode) begin
        offset     = lane_offset(p1_e0_r, 5'(m), i_shape.esize_log, i_shape.stride);
        position   = p1_k_r + POS_W'(offset);
        rd_ram[m]  = position[LANE_W-1:0];
        rd_addr[m] = RAM_AW'(position >> LANE_W);
      end else begin
        position   = (p1_u_r + POS_W'(m)) >> i_shape.rd_shift;
        rd_ram[m]  = p1_b0_r + LANE_W'(m);
        rd_addr[m] = RAM_AW'(p1_base_r + position);
      end
      if (i_shape.diag) begin
        rd_ram[m] = rd_ram[m] + rd_addr[m][LANE_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                 pq_valid_r;
  logic [BEAT_LLRS-1:0] pq_lane_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tb_valid_r      <= 1'b0;
      p1_valid_r      <= 1'b0;
      pq_valid_r      <= 1'b0;
      pq_lane_valid_r <= '0;
      misses_r        <= '0;
    end else begin
      if (i_start) begin
        misses_r <= '0;
      end
      if (tab_take) begin
        tb_valid_r <= 1'b1;
      end else if (rd_fire && i_shape.table_mode && tb_last) begin
        tb_valid_r <= 1'b0;
      end
      if (rd_fire && i_shape.table_mode && entry_miss) begin
        misses_r <= misses_r + 1'b1;
      end
      p1_valid_r <= rd_fire;
      for (int m = 0; m < BEAT_LLRS; m++) begin
        pq_lane_valid_r[m] <= p1_valid_r && (RUN_W'(m) < p1_len_r);
      end
      pq_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < BEAT_LLRS; m++) begin
      o_lane_addr[m] <= rd_addr[m];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_left_r  <= '0;
      out_lane_r <= '0;
      row_left_r <= '0;
      u_r        <= '0;
      rbase_r    <= '0;
      rowrot_r   <= '0;
      tb_r       <= '0;
      tb_count_r <= '0;
      tb_entry_r <= '0;
      tab_left_r <= '0;
      krow_r     <= '0;
      p1_k_r     <= '0;
      p1_e0_r    <= '0;
      p1_len_r   <= '0;
      p1_adv_r   <= '0;
      p1_lane_r  <= '0;
      p1_b0_r    <= '0;
      p1_u_r     <= '0;
      p1_base_r  <= '0;
      p1_end_r   <= 1'b0;
      p1_final_r <= 1'b0;
      o_adv      <= '0;
      o_lane     <= '0;
      o_lane_ram <= '0;
      o_zero     <= 1'b0;
      o_end      <= 1'b0;
      o_final    <= 1'b0;
    end else begin
      if (i_start) begin
        rd_left_r  <= i_llrs;
        tab_left_r <= i_llrs;
        row_left_r <= i_row_len;
        out_lane_r <= '0;
        u_r        <= '0;
        rbase_r    <= '0;
        rowrot_r   <= '0;
        krow_r     <= '0;
        tb_entry_r <= '0;
      end

      // Table beat, eight entries of 16 bits
      if (tab_take) begin
        tb_r       <= i_tab_data;
        tb_count_r <= (tab_left_r > LLR_CNT_W'(8)) ? 4'd8 : 4'(tab_left_r);
        tab_left_r <= (tab_left_r > LLR_CNT_W'(8)) ? tab_left_r - LLR_CNT_W'(8) : '0;
        tb_entry_r <= '0;
      end else if (rd_fire && i_shape.table_mode) begin
        tb_entry_r <= tb_entry_r + 1'b1;
      end

      // Read run
      if (rd_fire) begin
        rd_left_r  <= rd_left_r - LLR_CNT_W'(rd_len);
        out_lane_r <= out_lane_r + LANE_W'(rd_len);
        if (!i_shape.table_mode) begin
          if (POS_W'(rd_len) == row_left_r) begin
            row_left_r <= i_shape.row_len;
            u_r        <= '0;
            rowrot_r   <= rowrot_r + i_shape.esize_rot;
            krow_r     <= krow_r + (POS_W'(1) << i_shape.esize_log);
            if ((5'(rowrot_r) + 5'(i_shape.esize_rot)) >= 5'd16) begin
              rbase_r <= rbase_r + i_shape.cols;
            end
          end else begin
            row_left_r <= row_left_r - POS_W'(rd_len);
            u_r        <= u_r + POS_W'(rd_len);
          end
        end
      end

      p1_lane_r  <= out_lane_r;
      p1_adv_r   <= rd_len;
      p1_end_r   <= ((5'(out_lane_r) + rd_len) == 5'd16) || (LLR_CNT_W'(rd_len) == rd_left_r);
      p1_final_r <= LLR_CNT_W'(rd_len) == rd_left_r;
      if (i_shape.table_mode) begin
        p1_len_r  <= entry_miss ? '0 : RUN_W'(1);
        p1_b0_r   <= entry[LANE_W-1:0];
        p1_u_r    <= '0;
        p1_base_r <= POS_W'(entry[15:LANE_W]);
      end else begin
        p1_len_r  <= rd_len;
        p1_b0_r   <= u_r[LANE_W-1:0] + rowrot_r;
        p1_u_r    <= u_r;
        p1_base_r <= rbase_r;
      end
      p1_k_r     <= k0;
      p1_e0_r    <= rd_e0;

      o_adv      <= p1_adv_r;
      o_lane     <= p1_lane_r;
      o_lane_ram <= rd_ram;
      o_zero     <= p1_len_r == '0;
      o_end      <= p1_end_r;
      o_final    <= p1_final_r;
    end
  end

  assign o_valid      = pq_valid_r;
  assign o_lane_valid = pq_lane_valid_r;
  assign o_misses     = misses_r;

  // Write-side field of the shape
  logic unused_shape;
  assign unused_shape = ^{i_shape.col_len};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The run limits are one cycle behind the shape. Sampled i_rst_n keeps the
  // start edge out of a one-cycle reset, which disable iff misses when the
  // reset is driven at the clock edge.
  a_no_run_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rst_n && i_start |=> !rd_fire);

  a_read_run_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rd_fire |-> rd_len != '0);

endmodule
