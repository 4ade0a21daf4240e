// =============================================================================
// ak_sample_if.sv : radio-side sample ports and gain words
// =============================================================================

interface ak_sample_if
  import ak_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  logic [NUM_SPORT-1:0]            valid;
  logic [NUM_SPORT-1:0][ADC_W-1:0] sample_i;
  logic [NUM_SPORT-1:0][ADC_W-1:0] sample_q;
  logic [NUM_GAIN-1:0][GAIN_W-1:0] gain_word;
  logic                            gain_strobe;

  clocking cb @(posedge clk);
    default input #1step output #100ps;
    output valid, sample_i, sample_q;
    input  gain_word, gain_strobe, rst_n;
  endclocking

  // Samples as presented at each edge, for monitors
  clocking mon @(posedge clk);
    default input #1step;
    input valid, sample_i, sample_q;
  endclocking

endinterface
