// =============================================================================
// ak_cmac_acc.sv : complex MAC 40-bit saturating accumulators
// =============================================================================

module ak_cmac_acc
  import ak_pkg::*;
  import ak_cmac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Beat in, with the lanes that start from the beat value
    input beat_t                      i_beat,
    input logic        [NUM_LANE-1:0] i_load_re,
    input logic        [NUM_LANE-1:0] i_load_im,
    input logic signed [  BFLY_W-1:0] i_v_re   [NUM_LANE],
    input logic signed [  BFLY_W-1:0] i_v_im   [NUM_LANE],

    // Saturated accumulators, one stage later than the sums
    output beat_t                      o_beat,
    output logic signed [   ACC_W-1:0] o_acc_re [NUM_LANE],
    output logic signed [   ACC_W-1:0] o_acc_im [NUM_LANE],
    output logic        [NUM_LANE-1:0] o_over_re,
    output logic        [NUM_LANE-1:0] o_over_im,
    output logic                       o_busy
);

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // One component. The sum register holds the exact accumulator unless one
  // of the clamp flags is set, in which case the accumulator is that limit.
  // The limits plus the beat value are summed beside the accumulator, so the
  // flags only select among finished sums and the clamp decision moves to
  // the next stage.
  typedef struct packed {
    logic signed [ACC_W-1:0] sum;
    logic                    high;
    logic                    low;
  } part_t;

  // The accumulator sum is split in two halves with the upper half formed
  // for both carries, which keeps the carry chain of the loop short
  localparam int unsigned LOW_W = ACC_W / 2;

  function automatic logic signed [ACC_W:0] carry_select(input logic signed [ACC_W-1:0] a,
                                                         input logic signed [ACC_W-1:0] b);
    logic [LOW_W:0] low;
    logic [ACC_W-LOW_W:0] high_carry;
    logic [ACC_W-LOW_W:0] high_plain;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ACC_W-LOW_W+1:0] high_both;
    /* verilator lint_on UNUSEDSIGNAL */
    low        = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    high_plain = {a[ACC_W-1], a[ACC_W-1:LOW_W]} + {b[ACC_W-1], b[ACC_W-1:LOW_W]};
    // The carry enters as a low bit of both operands, so that synthesis
    // does not build this sum on top of the plain one
    high_both  = {a[ACC_W-1], a[ACC_W-1:LOW_W], 1'b1} + {b[ACC_W-1], b[ACC_W-1:LOW_W], 1'b1};
    high_carry = high_both[ACC_W-LOW_W+1:1];
    return {low[LOW_W] ? high_carry : high_plain, low[LOW_W-1:0]};
  endfunction

  function automatic part_t accumulate(input part_t state, input logic load,
                                       input logic signed [BFLY_W-1:0] value);
    logic signed [ACC_W:0] total;
    logic signed [ACC_W-1:0] wide;
    part_t next;
    wide  = ACC_W'(value);
    total = carry_select(state.sum, wide);
    if (load) begin
      next.sum  = wide;
      next.high = 1'b0;
      next.low  = 1'b0;
    end else if (state.high) begin
      next.sum  = ACC_MAX + wide;
      next.high = !value[BFLY_W-1] && (value != '0);
      next.low  = 1'b0;
    end else if (state.low) begin
      next.sum  = ACC_MIN + wide;
      next.high = 1'b0;
      next.low  = value[BFLY_W-1];
    end else begin
      next.sum  = total[ACC_W-1:0];
      next.high = !total[ACC_W] && total[ACC_W-1];
      next.low  = total[ACC_W] && !total[ACC_W-1];
    end
    return next;
  endfunction

  function automatic logic signed [ACC_W-1:0] clamp(input part_t state);
    if (state.high) begin
      return ACC_MAX;
    end else if (state.low) begin
      return ACC_MIN;
    end
    return state.sum;
  endfunction

  // ===========================================================================
  // Accumulate
  // ===========================================================================

  beat_t                sum_beat_r;
  part_t                part_re_r  [NUM_LANE];
  part_t                part_im_r  [NUM_LANE];
  logic  [NUM_LANE-1:0] over_re_r;
  logic  [NUM_LANE-1:0] over_im_r;

  part_t                part_re_nxt[NUM_LANE];
  part_t                part_im_nxt[NUM_LANE];

  always_comb begin
    for (int m = 0; m < NUM_LANE; m++) begin
      part_re_nxt[m] = accumulate(part_re_r[m], i_load_re[m], i_v_re[m]);
      part_im_nxt[m] = accumulate(part_im_r[m], i_load_im[m], i_v_im[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      sum_beat_r.valid <= 1'b0;
      over_re_r        <= '0;
      over_im_r        <= '0;
    end else begin
      sum_beat_r <= i_beat;
      over_re_r  <= '0;
      over_im_r  <= '0;
      if (i_beat.valid) begin
        for (int m = 0; m < NUM_LANE; m++) begin
          over_re_r[m] <= part_re_nxt[m].high || part_re_nxt[m].low;
          over_im_r[m] <= part_im_nxt[m].high || part_im_nxt[m].low;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat.valid) begin
      part_re_r <= part_re_nxt;
      part_im_r <= part_im_nxt;
    end
  end

  // ===========================================================================
  // Clamp
  // ===========================================================================

  beat_t                   beat_r;
  logic signed [ACC_W-1:0] acc_re_r[NUM_LANE];
  logic signed [ACC_W-1:0] acc_im_r[NUM_LANE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      beat_r.valid <= 1'b0;
    end else begin
      beat_r <= sum_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_beat_r.valid) begin
      for (int m = 0; m < NUM_LANE; m++) begin
        acc_re_r[m] <= clamp(part_re_r[m]);
        acc_im_r[m] <= clamp(part_im_r[m]);
      end
    end
  end

  assign o_beat    = beat_r;
  assign o_acc_re  = acc_re_r;
  assign o_acc_im  = acc_im_r;
  assign o_over_re = over_re_r;
  assign o_over_im = over_im_r;
  assign o_busy    = sum_beat_r.valid || beat_r.valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar m = 0; m < NUM_LANE; m++) begin : g_check
    a_one_limit_re :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_beat_r.valid |-> !(part_re_r[m].high && part_re_r[m].low));

    a_one_limit_im :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_beat_r.valid |-> !(part_im_r[m].high && part_im_r[m].low));
  end

endmodule
