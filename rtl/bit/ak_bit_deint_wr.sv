// =============================================================================
// ak_bit_deint_wr.sv : deinterleaver input beats and write runs
// =============================================================================

module ak_bit_deint_wr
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
    input shape_t                            i_shape,
    input logic   [          7:0][RUN_W-1:0] i_limit,
    input logic                              i_write,
    input logic                              i_go,

    // IN read beats
    input  logic   i_in_valid,
    input  wbeat_t i_in_data,
    output logic   o_in_ready,

    // Lanes of the last write run, registered
    output logic                             o_active,
    output logic [BEAT_LLRS-1:0]             o_lane_valid,
    output logic [BEAT_LLRS-1:0][LANE_W-1:0] o_lane_ram,
    output logic [BEAT_LLRS-1:0][RAM_AW-1:0] o_lane_addr,
    output logic [BEAT_LLRS-1:0][ LLR_W-1:0] o_lane_data,
    output logic                             o_last
);

  // ===========================================================================
  // Write run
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

  // Output position of the next input LLR in the OUTPUT layout
  logic   [    POS_W-1:0] j0;
  logic   [    POS_W-1:0] jcol_r;
  logic   [          2:0] wr_e0;
  logic   [    RUN_W-1:0] wr_limit;

  assign wr_e0 = rho_r[2:0] & i_shape.esize_mask;

  // The position follows from the column start and the place in the column:
  // group (rho div E) of stride S, and element rho mod E within it
  assign j0 = jcol_r + ((rho_r >> i_shape.esize_log) * POS_W'(i_shape.stride)) + POS_W'(wr_e0);

  assign wr_limit = (i_shape.layout != LAYOUT_OUTPUT) ? RUN_W'(BEAT_LLRS)
                  : i_shape.diag ? RUN_W'(DIAG_RUN) : i_limit[wr_e0];

  // Output position of every lane of a run
  logic [BEAT_LLRS-1:0][POS_W-1:0] wr_pos;

  always_comb begin
    for (int m = 0; m < BEAT_LLRS; m++) begin
      wr_pos[m] = j0 + POS_W'(lane_offset(wr_e0, 5'(m), i_shape.esize_log, i_shape.stride));
    end
  end

  assign wr_avail = ib_llrs_r - RUN_W'(in_lane_r);
  assign col_left = i_shape.col_len - rho_r;

  always_comb begin
    wr_len = wr_avail;
    if (POS_W'(wr_len) > col_left) begin
      wr_len = RUN_W'(col_left);
    end
    if (wr_len > wr_limit) begin
      wr_len = wr_limit;
    end
  end
  assign wr_fire = i_write && i_go && ib_valid_r;
  // The run ends the beat when no limit cuts it, which is known without the
  // run length itself, so the input ready stays short
  assign wr_beat_done = (POS_W'(wr_avail) <= col_left) && (wr_avail <= wr_limit);
  assign wr_b0 = colrot_r + rho_r[LANE_W-1:0];
  logic in_want;

  assign in_want = i_write && i_go && (in_left_r != '0) && (!ib_valid_r || (wr_fire && wr_beat_done));
  assign in_take = in_want && i_in_valid;
  assign o_in_ready = in_want;
  assign wbase_next_block = wbase_r + i_shape.cols;
  assign o_last = wr_fire && (LLR_CNT_W'(wr_len) == wr_left_r);

  // ===========================================================================
  // RAM and address of each lane
  // ===========================================================================

  logic [BEAT_LLRS-1:0][LANE_W-1:0] wr_ram;
  logic [BEAT_LLRS-1:0][RAM_AW-1:0] wr_addr;

  always_comb begin
    for (int m = 0; m < BEAT_LLRS; m++) begin
      logic [POS_W-1:0] position;
      position = '0;
      if (i_shape.layout == LAYOUT_OUTPUT) begin
        position   = wr_pos[m];
        wr_ram[m]  = position[LANE_W-1:0];
        wr_addr[m] = RAM_AW'(position >> LANE_W);
      end else begin
        wr_ram[m] = wr_b0 + LANE_W'(m);
        wr_addr[m] = ((5'(rho_r[LANE_W-1:0]) + 5'(m)) >= 5'd16)
                   ? RAM_AW'(wbase_next_block) : RAM_AW'(wbase_r);
      end
      if (i_shape.diag) begin
        wr_ram[m] = wr_ram[m] + wr_addr[m][LANE_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [BEAT_LLRS-1:0] wl_valid_r;
  logic                 wl_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ib_valid_r  <= 1'b0;
      wl_valid_r  <= '0;
      wl_active_r <= 1'b0;
    end else begin
      if (in_take) begin
        ib_valid_r <= 1'b1;
      end else if (wr_fire && wr_beat_done) begin
        ib_valid_r <= 1'b0;
      end
      for (int m = 0; m < BEAT_LLRS; m++) begin
        wl_valid_r[m] <= wr_fire && (RUN_W'(m) < wr_len);
      end
      wl_active_r <= wr_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < BEAT_LLRS; m++) begin
      o_lane_ram[m]  <= wr_ram[m];
      o_lane_addr[m] <= wr_addr[m];
      o_lane_data[m] <= llr_of(ib_r, in_lane_r + LANE_W'(m));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ib_r      <= '0;
      ib_llrs_r <= '0;
      in_left_r <= '0;
      wr_left_r <= '0;
      in_lane_r <= '0;
      rho_r     <= '0;
      col_r     <= '0;
      wbase_r   <= '0;
      colrot_r  <= '0;
      jcol_r    <= '0;
    end else begin
      if (i_start) begin
        in_left_r <= i_llrs;
        wr_left_r <= i_llrs;
        in_lane_r <= '0;
        rho_r     <= '0;
        col_r     <= '0;
        wbase_r   <= '0;
        colrot_r  <= '0;
        jcol_r    <= '0;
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
          colrot_r <= colrot_r + i_shape.esize_rot;
          jcol_r   <= jcol_r + (POS_W'(1) << i_shape.esize_log);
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
    end
  end

  assign o_active     = wl_active_r;
  assign o_lane_valid = wl_valid_r;

  // Read-side fields of the shape
  logic unused_shape;
  assign unused_shape = ^{i_shape.table_mode, i_shape.row_len, i_shape.rd_shift};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The run limits are one cycle behind the shape. Sampled i_rst_n keeps the
  // start edge out of a one-cycle reset, which disable iff misses when the
  // reset is driven at the clock edge.
  a_no_run_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_rst_n && i_start |=> !wr_fire);

  a_beat_done_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    wr_fire |-> wr_beat_done == ((RUN_W'(in_lane_r) + wr_len) == ib_llrs_r));

  a_write_run_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) wr_fire |-> wr_len != '0);

  a_in_only_when_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_in_ready |-> i_write);

  a_write_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    wr_fire && (5'(rho_r[LANE_W-1:0]) + wr_len > 5'd16) |-> wbase_next_block < POS_W'(RAM_DEPTH));

endmodule
