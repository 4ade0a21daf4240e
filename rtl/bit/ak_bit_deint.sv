// =============================================================================
// ak_bit_deint.sv : deinterleaver job shape, phases and buffer
// =============================================================================

module ak_bit_deint
  import ak_pkg::*;
  import ak_bit_pkg::*;
  import ak_bit_deint_pkg::*;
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

  // ===========================================================================
  // Job shape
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

  // Table mode and the INPUT layout store the block as one column of N rows.
  // The OUTPUT layout reads it as one row of N columns.
  shape_t shape_start;

  always_comb begin
    shape_start = '0;
    shape_start.table_mode = i_op == BIT_OP_DEINT_TAB;
    shape_start.layout = layout;
    shape_start.diag       = (i_param0[23:22] == '0)
                          && (((layout == LAYOUT_INPUT) && (rows_llr == POS_W'(DIAG_STRIDE)))
                              || ((layout == LAYOUT_OUTPUT) && (cols_llr == POS_W'(DIAG_STRIDE))));
    shape_start.col_len = i_llrs;
    shape_start.cols = POS_W'(1);
    shape_start.row_len = POS_W'(1);
    if (i_op == BIT_OP_DEINT_RC) begin
      shape_start.esize_log  = i_param0[23:22];
      shape_start.esize_mask = 3'((4'd1 << i_param0[23:22]) - 4'd1);
      case (layout)
        LAYOUT_SKEW: begin
          shape_start.col_len   = rows_llr;
          shape_start.cols      = POS_W'(i_param0[21:11]);
          shape_start.row_len   = cols_llr;
          shape_start.esize_rot = LANE_W'(1) << i_param0[23:22];
          shape_start.rd_shift  = 3'(i_param0[23:22]);
        end
        LAYOUT_INPUT: begin
          shape_start.row_len = cols_llr;
          shape_start.stride  = 3'(rows_llr);
        end
        default: begin
          shape_start.col_len  = rows_llr;
          shape_start.cols     = POS_W'(i_param0[21:11]);
          shape_start.row_len  = i_llrs;
          shape_start.rd_shift = 3'(LANE_W);
          shape_start.stride   = 3'(cols_llr);
        end
      endcase
    end
  end

  phase_e phase_r;
  logic   table_r;
  shape_t shape_r;
  shape_t shape;

  always_comb begin
    shape            = shape_r;
    shape.table_mode = table_r;
  end

  // Run limits by first element, read from the shape in the cycle after the
  // start. No run fires before the cycle after that.
  logic [7:0][RUN_W-1:0] limit_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 8; e++) begin
      limit_r[e] <= LIMITS[{shape_r.esize_log, shape_r.stride, 3'(e)}];
    end
  end

  // ===========================================================================
  // Write runs, read runs and the buffer
  // ===========================================================================

  logic                             wr_active;
  logic [BEAT_LLRS-1:0]             wr_valid;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] wr_ram;
  logic [BEAT_LLRS-1:0][RAM_AW-1:0] wr_addr;
  logic [BEAT_LLRS-1:0][ LLR_W-1:0] wr_data;
  logic                             wr_last;

  ak_bit_deint_wr u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (start_deint),
      .i_llrs      (i_llrs),
      .i_shape     (shape),
      .i_limit     (limit_r),
      .i_write     (phase_r == PH_WRITE),
      .i_go        (i_go),
      .i_in_valid  (i_in_valid),
      .i_in_data   (i_in_data),
      .o_in_ready  (o_in_ready),
      .o_active    (wr_active),
      .o_lane_valid(wr_valid),
      .o_lane_ram  (wr_ram),
      .o_lane_addr (wr_addr),
      .o_lane_data (wr_data),
      .o_last      (wr_last)
  );

  logic                             rd_valid;
  logic [BEAT_LLRS-1:0]             rd_lane_valid;
  logic [BEAT_LLRS-1:0][LANE_W-1:0] rd_ram;
  logic [BEAT_LLRS-1:0][RAM_AW-1:0] rd_addr;
  logic [    RUN_W-1:0]             rd_adv;
  logic [   LANE_W-1:0]             rd_lane;
  logic                             rd_zero;
  logic                             rd_end;
  logic                             rd_final;
  logic                             rd_last;

  ak_bit_deint_rd u_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (start_deint),
      .i_llrs      (i_llrs),
      .i_row_len   (shape_start.row_len),
      .i_shape     (shape),
      .i_limit     (limit_r),
      .i_read      (phase_r == PH_READ),
      .i_go        (i_go),
      .i_space     (i_space),
      .i_tab_valid (i_tab_valid),
      .i_tab_data  (i_tab_data),
      .o_tab_ready (o_tab_ready),
      .o_valid     (rd_valid),
      .o_lane_valid(rd_lane_valid),
      .o_lane_ram  (rd_ram),
      .o_lane_addr (rd_addr),
      .o_adv       (rd_adv),
      .o_lane      (rd_lane),
      .o_zero      (rd_zero),
      .o_end       (rd_end),
      .o_final     (rd_final),
      .o_last      (rd_last),
      .o_misses    (o_misses)
  );

  logic out_final;

  ak_bit_deint_buf u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_start        (start_deint),
      .i_wr_active    (wr_active),
      .i_wr_valid     (wr_valid),
      .i_wr_ram       (wr_ram),
      .i_wr_addr      (wr_addr),
      .i_wr_data      (wr_data),
      .i_rd_valid     (rd_valid),
      .i_rd_lane_valid(rd_lane_valid),
      .i_rd_ram       (rd_ram),
      .i_rd_addr      (rd_addr),
      .i_rd_adv       (rd_adv),
      .i_rd_lane      (rd_lane),
      .i_rd_zero      (rd_zero),
      .i_rd_end       (rd_end),
      .i_rd_final     (rd_final),
      .o_push         (o_push),
      .o_beat         (o_beat),
      .o_final        (out_final)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r <= PH_IDLE;
      table_r <= 1'b0;
    end else begin
      if (start_deint) begin
        phase_r <= PH_WRITE;
        table_r <= i_op == BIT_OP_DEINT_TAB;
      end
      if (wr_last) begin
        phase_r <= PH_READ;
      end
      if (rd_last) begin
        phase_r <= PH_DRAIN;
      end
      if ((phase_r == PH_DRAIN) && out_final) begin
        phase_r <= PH_DONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shape_r <= '0;
    end else if (start_deint) begin
      shape_r <= shape_start;
    end
  end

  assign o_done = phase_r == PH_DONE;

  logic unused;
  assign unused = ^{i_param0[31:24], shape_r.table_mode};

endmodule
