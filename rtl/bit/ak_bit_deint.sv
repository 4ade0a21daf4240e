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
  localparam int unsigned OFF_W = 8;

  // Buffer layouts. SKEW needs columns and rows of at least SHORT LLRs. With
  // shorter columns the block is kept in input order, with shorter rows in
  // output order, and the other phase then strides by at most SHORT - 1.
  typedef enum logic [1:0] {
    LAYOUT_SKEW   = 2'd0,
    LAYOUT_INPUT  = 2'd1,
    LAYOUT_OUTPUT = 2'd2
  } layout_e;

  localparam int unsigned SHORT = 8;

  // A stride of 4 LLRs meets only four RAMs in plain order, so for it the
  // buffer rotates each 16-LLR row by its address (RAM (p + p div 16) mod 16
  // for buffer position p), which keeps runs of 15 lanes in distinct RAMs.
  localparam int unsigned DIAG_STRIDE = 4;
  localparam int unsigned DIAG_RUN = 15;

  // Offset of lane m of a strided run from its first lane, for an element
  // offset e0 element its group of E and a stride S of at most SHORT - 1
  function automatic logic [OFF_W-1:0] lane_offset(input logic [2:0] e0, input logic [4:0] m,
                                                   input logic [1:0] esize_log,
                                                   input logic [2:0] stride);
    logic [4:0] t;
    logic [4:0] groups;
    logic [4:0] element;
    t       = 5'(e0) + m;
    groups  = t >> esize_log;
    element = t & ((5'd1 << esize_log) - 5'd1);
    return OFF_W'(groups) * OFF_W'(stride) + OFF_W'(element) - OFF_W'(e0);
  endfunction

  // Lanes of a strided run, from its first, whose offsets fall in distinct
  // RAMs. This depends only on e0 and the job's shape.
  function automatic logic [RUN_W-1:0] run_limit(input logic [2:0] e0, input logic [1:0] esize_log,
                                                 input logic [2:0] stride);
    logic [    RUN_W-1:0]             limit;
    logic                             clash;
    logic [BEAT_LLRS-1:0][LANE_W-1:0] ram;
    limit = RUN_W'(BEAT_LLRS);
    clash = 1'b0;
    for (int m = 0; m < BEAT_LLRS; m++) begin
      ram[m] = LANE_W'(lane_offset(e0, 5'(m), esize_log, stride));
    end
    for (int m = 1; m < BEAT_LLRS; m++) begin
      for (int n = 0; n < m; n++) begin
        if (!clash && ram[m] == ram[n]) begin
          clash = 1'b1;
          limit = RUN_W'(m);
        end
      end
    end
    return limit;
  endfunction

  // Every limit as a constant table indexed by {esize_log, stride, e0}
  localparam int unsigned LIMIT_KEYS = 256;

  function automatic logic [LIMIT_KEYS-1:0][RUN_W-1:0] limit_table();
    logic [LIMIT_KEYS-1:0][RUN_W-1:0] table_out;
    for (int k = 0; k < LIMIT_KEYS; k++) begin
      table_out[k] = run_limit(3'(k), 2'(k >> 6), 3'(k >> 3));
    end
    return table_out;
  endfunction

  localparam logic [LIMIT_KEYS-1:0][RUN_W-1:0] LIMITS = limit_table();

  // ===========================================================================
  // Job shape
  // ===========================================================================

  phase_e                  phase_r;
  logic                    table_r;
  logic    [          1:0] esize_log_r;
  logic    [    POS_W-1:0] col_len_r;
  logic    [    POS_W-1:0] row_len_r;
  logic    [    POS_W-1:0] cols_r;
  logic    [   LANE_W-1:0] esize_rot_r;
  layout_e                 layout_r;
  logic                    diag_r;
  logic    [          2:0] stride_r;
  logic    [          2:0] rd_shift_r;
  logic    [          2:0] esize_mask_r;

  // ===========================================================================
  // Write phase
  // ===========================================================================

  logic                    ib_valid_r;
  wbeat_t                  ib_r;
  logic    [    RUN_W-1:0] ib_llrs_r;
  logic    [LLR_CNT_W-1:0] in_left_r;
  logic    [LLR_CNT_W-1:0] wr_left_r;
  logic    [   LANE_W-1:0] in_lane_r;
  logic    [    POS_W-1:0] rho_r;
  logic    [    POS_W-1:0] col_r;
  logic    [    POS_W-1:0] wbase_r;
  logic    [   LANE_W-1:0] colrot_r;

  logic                    wr_fire;
  logic    [    RUN_W-1:0] wr_len;
  logic    [    RUN_W-1:0] wr_avail;
  logic    [    POS_W-1:0] col_left;
  logic                    wr_beat_done;
  logic    [   LANE_W-1:0] wr_b0;
  logic                    in_take;
  logic    [    POS_W-1:0] wbase_next_block;

  // Output position of the next input LLR in the OUTPUT layout
  logic    [    POS_W-1:0] j0_r;
  logic    [    POS_W-1:0] jcol_r;
  logic    [          2:0] wr_e0;
  logic    [    RUN_W-1:0] wr_limit;

  assign wr_e0 = rho_r[2:0] & esize_mask_r;

  // Run limits by first element, read from the shape in the cycle after the
  // start. No run fires before the cycle after that.
  logic [7:0][RUN_W-1:0] limit_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 8; e++) begin
      limit_r[e] <= LIMITS[{esize_log_r, stride_r, 3'(e)}];
    end
  end

  assign wr_limit = (layout_r != LAYOUT_OUTPUT) ? RUN_W'(BEAT_LLRS)
                  : diag_r ? RUN_W'(DIAG_RUN) : limit_r[wr_e0];

  // Output position of every lane of a run, and of the LLR after it, formed
  // beside the run length so that only a mux follows it
  logic [BEAT_LLRS:0][POS_W-1:0] wr_pos;

  always_comb begin
    for (int m = 0; m <= BEAT_LLRS; m++) begin
      wr_pos[m] = j0_r + POS_W'(lane_offset(wr_e0, 5'(m), esize_log_r, stride_r));
    end
  end
  assign wr_avail = ib_llrs_r - RUN_W'(in_lane_r);
  assign col_left = col_len_r - rho_r;

  always_comb begin
    wr_len = wr_avail;
    if (POS_W'(wr_len) > col_left) begin
      wr_len = RUN_W'(col_left);
    end
    if (wr_len > wr_limit) begin
      wr_len = wr_limit;
    end
  end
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

  // Input position of the next output LLR in the INPUT layout
  logic [POS_W-1:0] k0_r;
  logic [POS_W-1:0] krow_r;
  logic [      2:0] rd_e0;
  logic [RUN_W-1:0] rd_limit;

  assign rd_e0 = u_r[2:0] & esize_mask_r;
  assign rd_limit = (layout_r != LAYOUT_INPUT) ? RUN_W'(BEAT_LLRS)
                  : diag_r ? RUN_W'(DIAG_RUN) : limit_r[rd_e0];

  // Input position after a read run of each length
  logic [BEAT_LLRS:0][POS_W-1:0] rd_pos;

  always_comb begin
    for (int m = 0; m <= BEAT_LLRS; m++) begin
      rd_pos[m] = k0_r + POS_W'(lane_offset(rd_e0, 5'(m), esize_log_r, stride_r));
    end
  end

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
  logic [    POS_W-1:0]             p1_k_r;
  logic [          2:0]             p1_e0_r;
  logic                             p1_end_r;
  logic                             p1_final_r;

  // Lane stages ahead of the RAM crossbar: the write run's lanes, and the
  // read run's lanes one stage after p1
  logic [BEAT_LLRS-1:0]             wl_valid_r;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] wl_ram_r;
  logic [BEAT_LLRS-1:0][RAM_AW-1:0] wl_addr_r;
  logic [BEAT_LLRS-1:0][ LLR_W-1:0] wl_data_r;
  logic                             wl_active_r;

  logic                             pq_valid_r;
  logic [BEAT_LLRS-1:0]             pq_lane_valid_r;
  logic [BEAT_LLRS-1:0][RAM_AW-1:0] pq_addr_r;
  logic [    RUN_W-1:0]             pq_adv_r;
  logic [   LANE_W-1:0]             pq_lane_r;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] pq_ram_r;
  logic                             pq_zero_r;
  logic                             pq_end_r;
  logic                             pq_final_r;

  logic                             pr_valid_r;
  logic [    RUN_W-1:0]             pr_adv_r;
  logic [   LANE_W-1:0]             pr_lane_r;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] pr_ram_r;
  logic                             pr_zero_r;
  logic                             pr_end_r;
  logic                             pr_final_r;

  logic                             p2_valid_r;
  logic [    RUN_W-1:0]             p2_adv_r;
  logic [   LANE_W-1:0]             p2_lane_r;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] p2_ram_r;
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

  // Lanes are registered before the crossbar and requests before the RAMs,
  // so a write lands two cycles after its run and a read is one stage deeper.
  logic [  NUM_RAM-1:0]             ram_ce_r;
  logic [  NUM_RAM-1:0]             ram_we_r;
  logic [  NUM_RAM-1:0][RAM_AW-1:0] ram_addr_r;
  logic [  NUM_RAM-1:0][ LLR_W-1:0] ram_wdata_r;

  // RAM and address of each lane of the write run and of the read run
  logic [BEAT_LLRS-1:0][LANE_W-1:0] wr_ram;
  logic [BEAT_LLRS-1:0][RAM_AW-1:0] wr_addr;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] rd_ram;
  logic [BEAT_LLRS-1:0][RAM_AW-1:0] rd_addr;

  always_comb begin
    for (int m = 0; m < BEAT_LLRS; m++) begin
      logic [OFF_W-1:0] offset;
      logic [POS_W-1:0] position;
      offset = '0;

      if (layout_r == LAYOUT_OUTPUT) begin
        position   = wr_pos[m];
        wr_ram[m]  = position[LANE_W-1:0];
        wr_addr[m] = RAM_AW'(position >> LANE_W);
      end else begin
        wr_ram[m] = wr_b0 + LANE_W'(m);
        wr_addr[m] = ((5'(rho_r[LANE_W-1:0]) + 5'(m)) >= 5'd16)
                   ? RAM_AW'(wbase_next_block) : RAM_AW'(wbase_r);
      end

      if (layout_r == LAYOUT_INPUT && !table_r) begin
        offset     = lane_offset(p1_e0_r, 5'(m), esize_log_r, stride_r);
        position   = p1_k_r + POS_W'(offset);
        rd_ram[m]  = position[LANE_W-1:0];
        rd_addr[m] = RAM_AW'(position >> LANE_W);
      end else begin
        position   = (p1_u_r + POS_W'(m)) >> rd_shift_r;
        rd_ram[m]  = p1_b0_r + LANE_W'(m);
        rd_addr[m] = RAM_AW'(p1_base_r + position);
      end

      if (diag_r) begin
        wr_ram[m] = wr_ram[m] + wr_addr[m][LANE_W-1:0];
        rd_ram[m] = rd_ram[m] + rd_addr[m][LANE_W-1:0];
      end
    end
  end

  // Each RAM serves the one lane of the run that falls in it
  logic [NUM_RAM-1:0][RUN_W-1:0] ram_hits;

  always_comb begin
    for (int b = 0; b < NUM_RAM; b++) begin
      ram_hits[b]  = '0;
      ram_ce[b]    = 1'b0;
      ram_we[b]    = wl_active_r;
      ram_addr[b]  = '0;
      ram_wdata[b] = '0;
      for (int m = 0; m < BEAT_LLRS; m++) begin
        if (wl_active_r) begin
          if (wl_valid_r[m] && (wl_ram_r[m] == LANE_W'(b))) begin
            ram_hits[b]  = ram_hits[b] + 1'b1;
            ram_ce[b]    = 1'b1;
            ram_addr[b]  = wl_addr_r[m];
            ram_wdata[b] = wl_data_r[m];
          end
        end else if (pq_lane_valid_r[m] && (pq_ram_r[m] == LANE_W'(b))) begin
          ram_hits[b] = ram_hits[b] + 1'b1;
          ram_ce[b]   = 1'b1;
          ram_addr[b] = pq_addr_r[m];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < BEAT_LLRS; m++) begin
      wl_ram_r[m]  <= wr_ram[m];
      wl_addr_r[m] <= wr_addr[m];
      wl_data_r[m] <= llr_of(ib_r, 32'(in_lane_r + LANE_W'(m)));
      pq_addr_r[m] <= rd_addr[m];
    end
  end

  always_ff @(posedge i_clk) begin
    ram_we_r    <= ram_we;
    ram_addr_r  <= ram_addr;
    ram_wdata_r <= ram_wdata;
  end

  for (genvar b = 0; b < NUM_RAM; b++) begin : g_ram
    ak_ram_sp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(LLR_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_ce_r[b]),
        .i_we   (ram_we_r[b]),
        .i_addr (ram_addr_r[b]),
        .i_wdata(ram_wdata_r[b]),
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
      ram = p2_ram_r[m];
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

  // Layout of a row-column job, from its column and row lengths in LLRs
  logic    [POS_W-1:0] rows_llr;
  logic    [POS_W-1:0] cols_llr;
  layout_e             layout;

  assign rows_llr = POS_W'(i_param0[10:0]) << i_param0[23:22];
  assign cols_llr = POS_W'(i_param0[21:11]) << i_param0[23:22];

  always_comb begin
    layout = LAYOUT_SKEW;
    if (i_op == BIT_OP_DEINT_RC) begin
      if (rows_llr < POS_W'(SHORT)) begin
        layout = LAYOUT_INPUT;
      end else if (cols_llr < POS_W'(SHORT)) begin
        layout = LAYOUT_OUTPUT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r    <= PH_IDLE;
      ib_valid_r <= 1'b0;
      tb_valid_r <= 1'b0;
      p1_valid_r <= 1'b0;
      wl_valid_r <= '0;
      wl_active_r <= 1'b0;
      pq_valid_r <= 1'b0;
      pq_lane_valid_r <= '0;
      pr_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      ram_ce_r   <= '0;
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
      for (int m = 0; m < BEAT_LLRS; m++) begin
        wl_valid_r[m]      <= wr_fire && (RUN_W'(m) < wr_len);
        pq_lane_valid_r[m] <= p1_valid_r && (RUN_W'(m) < p1_len_r);
      end
      wl_active_r <= wr_fire;
      pq_valid_r <= p1_valid_r;
      pr_valid_r <= pq_valid_r;
      p2_valid_r <= pr_valid_r;
      ram_ce_r <= ram_ce;
      if ((phase_r == PH_DRAIN) && p2_valid_r && p2_final_r) begin
        phase_r <= PH_DONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ib_r         <= '0;
      ib_llrs_r    <= '0;
      in_left_r    <= '0;
      wr_left_r    <= '0;
      in_lane_r    <= '0;
      rho_r        <= '0;
      col_r        <= '0;
      wbase_r      <= '0;
      colrot_r     <= '0;
      rd_left_r    <= '0;
      out_lane_r   <= '0;
      row_left_r   <= '0;
      u_r          <= '0;
      rbase_r      <= '0;
      rowrot_r     <= '0;
      tb_r         <= '0;
      tb_count_r   <= '0;
      tb_entry_r   <= '0;
      tab_left_r   <= '0;
      esize_log_r  <= '0;
      col_len_r    <= '0;
      row_len_r    <= '0;
      cols_r       <= '0;
      esize_rot_r  <= '0;
      layout_r     <= LAYOUT_SKEW;
      diag_r       <= 1'b0;
      stride_r     <= '0;
      rd_shift_r   <= '0;
      esize_mask_r <= '0;
      j0_r         <= '0;
      jcol_r       <= '0;
      k0_r         <= '0;
      krow_r       <= '0;
      p1_k_r       <= '0;
      p1_e0_r      <= '0;
      p1_len_r     <= '0;
      p1_adv_r     <= '0;
      p1_lane_r    <= '0;
      p1_b0_r      <= '0;
      p1_u_r       <= '0;
      p1_base_r    <= '0;
      p1_end_r     <= 1'b0;
      p1_final_r   <= 1'b0;
      pq_adv_r     <= '0;
      pq_lane_r    <= '0;
      pq_ram_r     <= '0;
      pq_zero_r    <= 1'b0;
      pq_end_r     <= 1'b0;
      pq_final_r   <= 1'b0;
      pr_adv_r     <= '0;
      pr_lane_r    <= '0;
      pr_ram_r     <= '0;
      pr_zero_r    <= 1'b0;
      pr_end_r     <= 1'b0;
      pr_final_r   <= 1'b0;
      p2_adv_r     <= '0;
      p2_lane_r    <= '0;
      p2_ram_r     <= '0;
      p2_zero_r    <= 1'b0;
      p2_end_r     <= 1'b0;
      p2_final_r   <= 1'b0;
      ob_r         <= '0;
    end else begin
      if (start_deint) begin
        layout_r <= layout;
        diag_r       <= (i_param0[23:22] == '0)
                     && (((layout == LAYOUT_INPUT) && (rows_llr == POS_W'(DIAG_STRIDE)))
                         || ((layout == LAYOUT_OUTPUT) && (cols_llr == POS_W'(DIAG_STRIDE))));
        esize_log_r <= '0;
        esize_mask_r <= '0;
        esize_rot_r <= '0;
        rd_shift_r <= '0;
        stride_r <= '0;
        col_len_r <= i_llrs;
        cols_r <= POS_W'(1);
        row_len_r <= POS_W'(1);
        row_left_r <= POS_W'(1);

        // Table mode and the INPUT layout store the block as one column of N
        // rows. The OUTPUT layout reads it as one row of N columns.
        if (i_op == BIT_OP_DEINT_RC) begin
          esize_log_r  <= i_param0[23:22];
          esize_mask_r <= 3'((4'd1 << i_param0[23:22]) - 4'd1);
          case (layout)
            LAYOUT_SKEW: begin
              col_len_r   <= rows_llr;
              cols_r      <= POS_W'(i_param0[21:11]);
              row_len_r   <= cols_llr;
              row_left_r  <= cols_llr;
              esize_rot_r <= LANE_W'(1) << i_param0[23:22];
              rd_shift_r  <= 3'(i_param0[23:22]);
            end
            LAYOUT_INPUT: begin
              row_len_r  <= cols_llr;
              row_left_r <= cols_llr;
              stride_r   <= 3'(rows_llr);
            end
            default: begin
              col_len_r  <= rows_llr;
              cols_r     <= POS_W'(i_param0[21:11]);
              row_len_r  <= i_llrs;
              row_left_r <= i_llrs;
              rd_shift_r <= 3'(LANE_W);
              stride_r   <= 3'(cols_llr);
            end
          endcase
        end

        in_left_r  <= i_llrs;
        wr_left_r  <= i_llrs;
        rd_left_r  <= i_llrs;
        tab_left_r <= i_llrs;
        in_lane_r  <= '0;
        rho_r      <= '0;
        col_r      <= '0;
        wbase_r    <= '0;
        colrot_r   <= '0;
        j0_r       <= '0;
        jcol_r     <= '0;
        out_lane_r <= '0;
        u_r        <= '0;
        rbase_r    <= '0;
        rowrot_r   <= '0;
        k0_r       <= '0;
        krow_r     <= '0;
        tb_entry_r <= '0;
        ob_r       <= '0;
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
          jcol_r   <= jcol_r + (POS_W'(1) << esize_log_r);
          j0_r     <= jcol_r + (POS_W'(1) << esize_log_r);
        end else begin
          rho_r <= rho_r + POS_W'(wr_len);
          j0_r  <= wr_pos[wr_len];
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
            krow_r     <= krow_r + (POS_W'(1) << esize_log_r);
            k0_r       <= krow_r + (POS_W'(1) << esize_log_r);
            if ((5'(rowrot_r) + 5'(esize_rot_r)) >= 5'd16) begin
              rbase_r <= rbase_r + cols_r;
            end
          end else begin
            row_left_r <= row_left_r - POS_W'(rd_len);
            u_r        <= u_r + POS_W'(rd_len);
            k0_r       <= rd_pos[rd_len];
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
      p1_k_r <= k0_r;
      p1_e0_r <= rd_e0;

      pq_adv_r <= p1_adv_r;
      pq_lane_r <= p1_lane_r;
      pq_ram_r <= rd_ram;
      pq_zero_r <= p1_len_r == '0;
      pq_end_r <= p1_end_r;
      pq_final_r <= p1_final_r;

      pr_adv_r <= pq_adv_r;
      pr_lane_r <= pq_lane_r;
      pr_ram_r <= pq_ram_r;
      pr_zero_r <= pq_zero_r;
      pr_end_r <= pq_end_r;
      pr_final_r <= pq_final_r;

      p2_adv_r <= pr_adv_r;
      p2_lane_r <= pr_lane_r;
      p2_ram_r <= pr_ram_r;
      p2_zero_r <= pr_zero_r;
      p2_end_r <= pr_end_r;
      p2_final_r <= pr_final_r;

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

  // The lanes of a run fall in distinct RAMs
  for (genvar b = 0; b < NUM_RAM; b++) begin : g_assert_ram
    a_one_lane_per_ram :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) ram_hits[b] <= RUN_W'(1));
  end

  // The run limits are one cycle behind the shape
  a_no_run_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    start_deint |=> !wr_fire && !rd_fire);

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
