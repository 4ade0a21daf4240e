// =============================================================================
// ak_cmac_result.sv : complex MAC headroom, dot result and saturation count
// =============================================================================

module ak_cmac_result
  import ak_pkg::*;
  import ak_cmac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_start,
    input logic i_pass_start,

    // Last pipeline stage
    input logic                  i_fft_push,
    input logic                  i_dot_valid,
    input cbeat_t                i_out,
    input logic   [NUM_LANE-1:0] i_out_sat_re,
    input logic   [NUM_LANE-1:0] i_out_sat_im,
    input logic   [NUM_LANE-1:0] i_acc_over_re,
    input logic   [NUM_LANE-1:0] i_acc_over_im,

    // Results
    output logic   [SAMPLE_W-2:0] o_out_or,
    output cword_t                o_dot,
    output logic   [SATCNT_W-1:0] o_sat_count,
    output logic                  o_sat_any
);

  function automatic logic [SAMPLE_W-2:0] magnitude(input logic [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-2:0] ^ {(SAMPLE_W - 1) {value[SAMPLE_W-1]}};
  endfunction

  // ===========================================================================
  // Output headroom and dot result
  // ===========================================================================

  logic   [SAMPLE_W-2:0] out_or_r;
  cword_t                dot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_pass_start) begin
      out_or_r <= '0;
    end else if (i_fft_push) begin
      out_or_r <= out_or_r | magnitude(i_out[0].re) | magnitude(i_out[0].im) |
          magnitude(i_out[1].re) | magnitude(i_out[1].im) | magnitude(i_out[2].re) |
          magnitude(i_out[2].im) | magnitude(i_out[3].re) | magnitude(i_out[3].im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      dot_r <= '0;
    end else if (i_dot_valid) begin
      dot_r <= i_out[0];
    end
  end

  assign o_out_or = out_or_r;
  assign o_dot    = dot_r;

  // ===========================================================================
  // Saturation count
  // ===========================================================================

  logic [         4:0] events;
  logic [SATCNT_W-1:0] sat_count_r;
  logic                sat_any_r;
  logic [  SATCNT_W:0] sat_sum;

  always_comb begin
    events = '0;
    for (int m = 0; m < NUM_LANE; m++) begin
      events = events + 5'(i_out_sat_re[m]) + 5'(i_out_sat_im[m])
             + 5'(i_acc_over_re[m]) + 5'(i_acc_over_im[m]);
    end
    sat_sum = {1'b0, sat_count_r} + (SATCNT_W + 1)'(events);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      sat_count_r <= '0;
      sat_any_r   <= 1'b0;
    end else if (events != '0) begin
      sat_count_r <= sat_sum[SATCNT_W] ? '1 : sat_sum[SATCNT_W-1:0];
      sat_any_r   <= 1'b1;
    end
  end

  assign o_sat_count = sat_count_r;
  assign o_sat_any   = sat_any_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_count_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(sat_count_r));

endmodule
