// =============================================================================
// ak_vit_bm.sv : soft input window, depuncturing and branch metrics
// =============================================================================

module ak_vit_bm
  import ak_pkg::*;
  import ak_vit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job set-up
    input logic               i_init,
    input logic [  LEN_W-1:0] i_len,
    input logic [COUNT_W-1:0] i_in_count,
    input logic [PAT_LEN-1:0] i_keep0,
    input logic [PAT_LEN-1:0] i_keep1,
    input logic [PHASE_W-1:0] i_period_m1,
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_run,

    // Input stream
    input  logic                             i_rd_valid,
    input  logic [NUM_LANE-1:0][CWORD_W-1:0] i_rd_data,
    output logic                             o_rd_ready,

    // Branch metrics, indexed by {c1, c0}
    output logic                        o_valid,
    output logic signed [3:0][BM_W-1:0] o_bm,
    input  logic                        i_take,

    // Status
    output logic               o_runout,
    output logic [PHASE_W-1:0] o_phase
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic        [WIN_VALUES-1:0][SOFT_W-1:0] win_r;
  logic        [           1:0]             half_valid_r;
  logic                                     wr_half_r;
  logic        [    WIN_AW-1:0]             ptr_r;
  logic        [      WIN_AW:0]             count_r;
  logic        [  VALUES_W-1:0]             remain_r;
  logic        [     LEN_W-1:0]             steps_r;
  logic        [   PHASE_W-1:0]             phase_r;
  logic                                     runout_r;
  logic                                     valid_r;
  logic signed [           3:0][  BM_W-1:0] bm_r;

  // ===========================================================================
  // Depuncture
  // ===========================================================================

  logic                                     keep0;
  logic                                     keep1;
  logic        [           1:0]             need;
  logic                                     have;
  logic                                     short;
  logic                                     slot_free;
  logic                                     produce;
  logic                                     take_beat;
  logic signed [    SOFT_W-1:0]             y0;
  logic signed [    SOFT_W-1:0]             y1;
  logic        [    WIN_AW-1:0]             ptr_nxt;

  assign keep0     = i_keep0[phase_r];
  assign keep1     = i_keep1[phase_r];
  assign need      = {1'b0, keep0} + {1'b0, keep1};
  assign have      = count_r >= (WIN_AW + 1)'(need);
  assign short     = remain_r < VALUES_W'(need);
  assign slot_free = !valid_r || i_take;
  assign produce   = i_run && !runout_r && (steps_r != '0) && slot_free && have && !short;
  assign take_beat = i_run && i_rd_valid && !half_valid_r[wr_half_r];
  assign ptr_nxt   = ptr_r + WIN_AW'(need);

  always_comb begin
    y0 = '0;
    y1 = '0;
    if (keep0) begin
      y0 = win_r[ptr_r];
    end
    if (keep1) begin
      y1 = win_r[ptr_r+WIN_AW'(keep0)];
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= '0;
      wr_half_r    <= 1'b0;
      ptr_r        <= '0;
      count_r      <= '0;
      remain_r     <= '0;
      steps_r      <= '0;
      phase_r      <= '0;
      runout_r     <= 1'b0;
      valid_r      <= 1'b0;
      bm_r         <= '0;
    end else if (i_init) begin
      half_valid_r <= '0;
      wr_half_r    <= 1'b0;
      ptr_r        <= '0;
      count_r      <= '0;
      remain_r     <= (i_in_count == '0) ? VALUES_W'(4 * BANK_WORDS) : {i_in_count, 2'b00};
      steps_r      <= i_len;
      phase_r      <= i_phase;
      runout_r     <= 1'b0;
      valid_r      <= 1'b0;
    end else begin
      logic [1:0] half_valid_nxt;
      half_valid_nxt = half_valid_r;

      if (take_beat) begin
        half_valid_nxt[wr_half_r] = 1'b1;
        wr_half_r <= !wr_half_r;
      end

      if (produce) begin
        ptr_r    <= ptr_nxt;
        remain_r <= remain_r - VALUES_W'(need);
        steps_r  <= steps_r - 1'b1;
        phase_r  <= (phase_r == i_period_m1) ? '0 : phase_r + 1'b1;
        if (ptr_nxt[WIN_AW-1] != ptr_r[WIN_AW-1]) begin
          half_valid_nxt[ptr_r[WIN_AW-1]] = 1'b0;
        end
        bm_r[0] <= BM_W'(y0) + BM_W'(y1);
        bm_r[1] <= BM_W'(y1) - BM_W'(y0);
        bm_r[2] <= BM_W'(y0) - BM_W'(y1);
        bm_r[3] <= -(BM_W'(y0) + BM_W'(y1));
      end

      count_r <= count_r + (take_beat ? (WIN_AW + 1)'(BEAT_VALUES) : '0)
               - (produce ? (WIN_AW + 1)'(need) : '0);
      half_valid_r <= half_valid_nxt;

      if (i_run && !runout_r && (steps_r != '0) && short) begin
        runout_r <= 1'b1;
      end

      if (produce) begin
        valid_r <= 1'b1;
      end else if (i_take) begin
        valid_r <= 1'b0;
      end
    end
  end

  // Beat into the free half of the window
  always_ff @(posedge i_clk) begin
    if (take_beat) begin
      for (int v = 0; v < BEAT_VALUES; v++) begin
        win_r[{wr_half_r, 4'(v)}] <= i_rd_data[v/4][8*(v%4)+:SOFT_W];
      end
    end
  end

  assign o_rd_ready = i_run && !half_valid_r[wr_half_r];
  assign o_valid    = valid_r;
  assign o_bm       = bm_r;
  assign o_runout   = runout_r;
  assign o_phase    = phase_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> valid_r);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (WIN_AW + 1)'(WIN_VALUES));

  a_read_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    produce && keep0 |-> half_valid_r[ptr_r[WIN_AW-1]]);

endmodule
