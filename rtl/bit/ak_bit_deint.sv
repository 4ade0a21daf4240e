// =============================================================================
// ak_bit_deint.sv : deinterleaver block buffer, write and read runs
// =============================================================================

module ak_bit_deint
  import ak_pkg::*;
  import ak_bit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Job
    input logic                 i_run_start,
    input logic                 i_go,
    input logic [     OP_W-1:0] i_op,
    input logic [     XLEN-1:0] i_param0,
    input logic [LLR_CNT_W-1:0] i_llrs,

    // IN and TAB read beats
    input  logic   i_in_valid,
    input  wbeat_t i_in_data,
    output logic   o_in_ready,
    input  logic   i_tab_valid,
    input  wbeat_t i_tab_data,
    output logic   o_tab_ready,

    // Output beats
    input  logic   i_space,
    output logic   o_push,
    output obeat_t o_beat,

    // Status
    output logic                 o_done,
    output logic [LLR_CNT_W-1:0] o_misses
);

  typedef enum logic [2:0] {
    PH_IDLE  = 3'd0,
    PH_WRITE = 3'd1,
    PH_READ  = 3'd2,
    PH_DRAIN = 3'd3,
    PH_DONE  = 3'd4
  } phase_e;

  localparam int unsigned LANE_W = 4;
  localparam int unsigned RUN_W = 5;
  localparam int unsigned POS_W = 12;

  // ===========================================================================
  // Job shape
  // ===========================================================================

  phase_e                 phase_r;
  logic                   table_r;
  logic   [          1:0] esize_log_r;
  logic   [    POS_W-1:0] col_len_r;
  logic   [    POS_W-1:0] row_len_r;
  logic   [    POS_W-1:0] cols_r;
  logic   [   LANE_W-1:0] esize_rot_r;

  // ===========================================================================
  // Write phase
  // ===========================================================================

  logic                   ib_valid_r;
  wbeat_t                 ib_r;
  logic   [    RUN_W-1:0] ib_llrs_r;
  logic   [LLR_CNT_W-1:0] in_left_r;
  logic   [LLR_CNT_W-1:0] wr_left_r;
  logic   [   LANE_W-1:0] in_lane_r;
  logic   [    POS_W-1:0] rho_r;
  logic   [    POS_W-1:0] col_r;
  logic   [    POS_W-1:0] wbase_r;
  logic   [   LANE_W-1:0] colrot_r;

  logic                   wr_fire;
  logic   [    RUN_W-1:0] wr_len;
  logic   [    RUN_W-1:0] wr_avail;
  logic   [    POS_W-1:0] col_left;
  logic                   wr_beat_done;
  logic   [   LANE_W-1:0] wr_b0;
  logic                   in_take;
  logic   [    POS_W-1:0] wbase_next_block;

  assign wr_avail = ib_llrs_r - RUN_W'(in_lane_r);
  assign col_left = col_len_r - rho_r;
  assign wr_len   = (POS_W'(wr_avail) < col_left) ? wr_avail : RUN_W'(col_left);
  assign wr_fire  = (phase_r == PH_WRITE) && i_go && ib_valid_r;
  assign wr_beat_done = (RUN_W'(in_lane_r) + wr_len) == ib_llrs_r;
  assign wr_b0    = colrot_r + rho_r[LANE_W-1:0];
  logic in_want;

  assign in_want  = (phase_r == PH_WRITE) && i_go && (in_left_r != '0)
                 && (!ib_valid_r || (wr_fire && wr_beat_done));
  assign in_take = in_want && i_in_valid;
  assign o_in_ready = in_want;
  assign wbase_next_block = wbase_r + cols_r;

  // ===========================================================================
  // Read phase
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

  always_comb begin
    rd_len = lane_room;
    if (POS_W'(rd_len) > row_left_r) begin
      rd_len = RUN_W'(row_left_r);
    end
    if (LLR_CNT_W'(rd_len) > rd_left_r) begin
      rd_len = RUN_W'(rd_left_r);
    end
    if (table_r) begin
      rd_len = RUN_W'(1);
    end
  end

  assign entry      = tb_r[tb_entry_r[2:1]][16*tb_entry_r[0]+:16];
  assign entry_miss = entry >= 16'(i_llrs);
  assign tb_last    = 4'(tb_entry_r) + 4'd1 == tb_count_r;
  assign rd_fire    = (phase_r == PH_READ) && i_go && i_space && (!table_r || tb_valid_r);
  logic tab_want;

  assign tab_want   = (phase_r == PH_READ) && table_r && i_go && (tab_left_r != '0)
                   && (!tb_valid_r || (rd_fire && tb_last));
  assign tab_take = tab_want && i_tab_valid;
  assign o_tab_ready = tab_want;

  // ===========================================================================
  // Read pipeline: run, RAM, assembly
  // ===========================================================================

  logic                             p1_valid_r;
  logic [    RUN_W-1:0]             p1_len_r;
  logic [    RUN_W-1:0]             p1_adv_r;
  logic [   LANE_W-1:0]             p1_lane_r;
  logic [   LANE_W-1:0]             p1_b0_r;
  logic [    POS_W-1:0]             p1_u_r;
  logic [    POS_W-1:0]             p1_base_r;
  logic                             p1_end_r;
  logic                             p1_final_r;

  logic                             p2_valid_r;
  logic [    RUN_W-1:0]             p2_adv_r;
  logic [   LANE_W-1:0]             p2_lane_r;
  logic [   LANE_W-1:0]             p2_b0_r;
  logic                             p2_zero_r;
  logic                             p2_end_r;
  logic                             p2_final_r;

  logic [BEAT_LLRS-1:0][ LLR_W-1:0] ob_r;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  logic [  NUM_RAM-1:0]             ram_ce;
  logic [  NUM_RAM-1:0]             ram_we;
  logic [  NUM_RAM-1:0][RAM_AW-1:0] ram_addr;
  logic [  NUM_RAM-1:0][ LLR_W-1:0] ram_wdata;
  logic [  NUM_RAM-1:0][ LLR_W-1:0] ram_rdata;

  always_comb begin
    for (int b = 0; b < NUM_RAM; b++) begin
      logic [LANE_W-1:0] m_wr;
      logic [LANE_W-1:0] in_lane;
      logic [LANE_W-1:0] m_rd;
      logic [ POS_W-1:0] column;
      logic [RAM_AW-1:0] address;

      // Write run: lane in_lane + m goes to RAM b0 + m
      m_wr         = LANE_W'(b) - wr_b0;
      in_lane      = in_lane_r + m_wr;
      ram_wdata[b] = llr_of(ib_r, 32'(in_lane));

      // Read run: RAM p1_b0 + m feeds output lane p1_lane + m
      m_rd         = LANE_W'(b) - p1_b0_r;
      column       = (p1_u_r + POS_W'(m_rd)) >> esize_log_r;
      address      = RAM_AW'(p1_base_r + column);

      if (phase_r == PH_WRITE) begin
        ram_ce[b] = wr_fire && (RUN_W'(m_wr) < wr_len);
        ram_we[b] = 1'b1;
        ram_addr[b] = ((5'(rho_r[LANE_W-1:0]) + 5'(m_wr)) >= 5'd16)
                    ? RAM_AW'(wbase_next_block) : RAM_AW'(wbase_r);
      end else begin
        ram_ce[b]   = p1_valid_r && (RUN_W'(m_rd) < p1_len_r);
        ram_we[b]   = 1'b0;
        ram_addr[b] = address;
      end
    end
  end

  for (genvar b = 0; b < NUM_RAM; b++) begin : g_ram
    ak_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(LLR_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_ce[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(ram_wdata[b]),
        .o_rdata(ram_rdata[b])
    );
  end

  // ===========================================================================
  // Assembly of output beats
  // ===========================================================================

  logic [BEAT_LLRS-1:0][LLR_W-1:0] ob_merged;
  logic [    RUN_W-1:0]            lanes_used;

  always_comb begin
    ob_merged = ob_r;
    for (int lane = 0; lane < BEAT_LLRS; lane++) begin
      logic [LANE_W-1:0] m;
      logic [LANE_W-1:0] ram;
      m   = LANE_W'(lane) - p2_lane_r;
      ram = p2_b0_r + m;
      if (p2_valid_r && (LANE_W'(lane) >= p2_lane_r) && (RUN_W'(m) < p2_adv_r)) begin
        ob_merged[lane] = p2_zero_r ? '0 : ram_rdata[ram];
      end
    end

    lanes_used = RUN_W'(p2_lane_r) + p2_adv_r;
    o_beat     = '0;
    for (int lane = 0; lane < BEAT_LLRS; lane++) begin
      o_beat.data[lane/4][8*(lane%4)+:8] = llr_byte(ob_merged[lane]);
    end
    for (int w = 0; w < NUM_LANE; w++) begin
      o_beat.mask[w] = RUN_W'(4 * w) < lanes_used;
    end
  end

  assign o_push = p2_valid_r && p2_end_r && !i_flush;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic start_deint;
  assign start_deint = i_run_start && ((i_op == BIT_OP_DEINT_RC) || (i_op == BIT_OP_DEINT_TAB));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r    <= PH_IDLE;
      ib_valid_r <= 1'b0;
      tb_valid_r <= 1'b0;
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      table_r    <= 1'b0;
      misses_r   <= '0;
    end else begin
      if (start_deint) begin
        phase_r  <= PH_WRITE;
        table_r  <= i_op == BIT_OP_DEINT_TAB;
        misses_r <= '0;
      end

      // Write phase
      if (in_take) begin
        ib_valid_r <= 1'b1;
      end else if (wr_fire && wr_beat_done) begin
        ib_valid_r <= 1'b0;
      end
      if (wr_fire && (LLR_CNT_W'(wr_len) == wr_left_r)) begin
        phase_r <= PH_READ;
      end

      // Read phase
      if (tab_take) begin
        tb_valid_r <= 1'b1;
      end else if (rd_fire && table_r && tb_last) begin
        tb_valid_r <= 1'b0;
      end
      if (rd_fire && (LLR_CNT_W'(rd_len) == rd_left_r)) begin
        phase_r <= PH_DRAIN;
      end
      if (rd_fire && table_r && entry_miss) begin
        misses_r <= misses_r + 1'b1;
      end
      p1_valid_r <= rd_fire;
      p2_valid_r <= p1_valid_r;
      if ((phase_r == PH_DRAIN) && p2_valid_r && p2_final_r) begin
        phase_r <= PH_DONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ib_r        <= '0;
      ib_llrs_r   <= '0;
      in_left_r   <= '0;
      wr_left_r   <= '0;
      in_lane_r   <= '0;
      rho_r       <= '0;
      col_r       <= '0;
      wbase_r     <= '0;
      colrot_r    <= '0;
      rd_left_r   <= '0;
      out_lane_r  <= '0;
      row_left_r  <= '0;
      u_r         <= '0;
      rbase_r     <= '0;
      rowrot_r    <= '0;
      tb_r        <= '0;
      tb_count_r  <= '0;
      tb_entry_r  <= '0;
      tab_left_r  <= '0;
      esize_log_r <= '0;
      col_len_r   <= '0;
      row_len_r   <= '0;
      cols_r      <= '0;
      esize_rot_r <= '0;
      p1_len_r    <= '0;
      p1_adv_r    <= '0;
      p1_lane_r   <= '0;
      p1_b0_r     <= '0;
      p1_u_r      <= '0;
      p1_base_r   <= '0;
      p1_end_r    <= 1'b0;
      p1_final_r  <= 1'b0;
      p2_adv_r    <= '0;
      p2_lane_r   <= '0;
      p2_b0_r     <= '0;
      p2_zero_r   <= 1'b0;
      p2_end_r    <= 1'b0;
      p2_final_r  <= 1'b0;
      ob_r        <= '0;
    end else begin
      if (start_deint) begin
        // Table mode stores the block as one column of N rows
        if (i_op == BIT_OP_DEINT_TAB) begin
          esize_log_r <= '0;
          col_len_r   <= i_llrs;
          row_len_r   <= POS_W'(1);
          cols_r      <= POS_W'(1);
          esize_rot_r <= LANE_W'(1);
        end else begin
          esize_log_r <= i_param0[23:22];
          col_len_r   <= POS_W'(i_param0[10:0]) << i_param0[23:22];
          row_len_r   <= POS_W'(i_param0[21:11]) << i_param0[23:22];
          cols_r      <= POS_W'(i_param0[21:11]);
          esize_rot_r <= LANE_W'(1) << i_param0[23:22];
        end
        row_left_r <= (i_op == BIT_OP_DEINT_TAB) ? POS_W'(1)
                    : POS_W'(i_param0[21:11]) << i_param0[23:22];
        in_left_r <= i_llrs;
        wr_left_r <= i_llrs;
        rd_left_r <= i_llrs;
        tab_left_r <= i_llrs;
        in_lane_r <= '0;
        rho_r <= '0;
        col_r <= '0;
        wbase_r <= '0;
        colrot_r <= '0;
        out_lane_r <= '0;
        u_r <= '0;
        rbase_r <= '0;
        rowrot_r <= '0;
        tb_entry_r <= '0;
        ob_r <= '0;
      end


      // Input beat
      if (in_take) begin
        ib_r      <= i_in_data;
        ib_llrs_r <= (in_left_r > LLR_CNT_W'(BEAT_LLRS)) ? RUN_W'(BEAT_LLRS) : RUN_W'(in_left_r);
        in_left_r <= (in_left_r > LLR_CNT_W'(BEAT_LLRS)) ? in_left_r - LLR_CNT_W'(BEAT_LLRS) : '0;
      end

      // Write run
      if (wr_fire) begin
        wr_left_r <= wr_left_r - LLR_CNT_W'(wr_len);
        in_lane_r <= in_lane_r + LANE_W'(wr_len);
        if (POS_W'(wr_len) == col_left) begin
          rho_r    <= '0;
          col_r    <= col_r + 1'b1;
          wbase_r  <= col_r + 1'b1;
          colrot_r <= colrot_r + esize_rot_r;
        end else begin
          rho_r <= rho_r + POS_W'(wr_len);
          if ((5'(rho_r[LANE_W-1:0]) + wr_len) >= 5'd16) begin
            wbase_r <= wbase_next_block;
          end
        end
      end
      if (in_take) begin
        in_lane_r <= '0;
      end

      // Table beat, eight entries of 16 bits
      if (tab_take) begin
        tb_r       <= i_tab_data;
        tb_count_r <= (tab_left_r > LLR_CNT_W'(8)) ? 4'd8 : 4'(tab_left_r);
        tab_left_r <= (tab_left_r > LLR_CNT_W'(8)) ? tab_left_r - LLR_CNT_W'(8) : '0;
        tb_entry_r <= '0;
      end else if (rd_fire && table_r) begin
        tb_entry_r <= tb_entry_r + 1'b1;
      end

      // Read run
      if (rd_fire) begin
        rd_left_r  <= rd_left_r - LLR_CNT_W'(rd_len);
        out_lane_r <= out_lane_r + LANE_W'(rd_len);
        if (!table_r) begin
          if (POS_W'(rd_len) == row_left_r) begin
            row_left_r <= row_len_r;
            u_r        <= '0;
            rowrot_r   <= rowrot_r + esize_rot_r;
            if ((5'(rowrot_r) + 5'(esize_rot_r)) >= 5'd16) begin
              rbase_r <= rbase_r + cols_r;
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
      if (table_r) begin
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

      p2_adv_r   <= p1_adv_r;
      p2_lane_r  <= p1_lane_r;
      p2_b0_r    <= p1_b0_r;
      p2_zero_r  <= p1_len_r == '0;
      p2_end_r   <= p1_end_r;
      p2_final_r <= p1_final_r;

      if (p2_valid_r) begin
        ob_r <= p2_end_r ? '0 : ob_merged;
      end
    end
  end

  assign o_done   = phase_r == PH_DONE;
  assign o_misses = misses_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_write_run_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) wr_fire |-> wr_len != '0);

  a_read_run_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) rd_fire |-> rd_len != '0);

  a_in_only_when_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_in_ready |-> phase_r == PH_WRITE);

  logic unused;
  assign unused = ^{i_param0[31:24]};

  a_write_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    wr_fire && (5'(rho_r[LANE_W-1:0]) + wr_len > 5'd16) |-> wbase_next_block < POS_W'(RAM_DEPTH));

endmodule
