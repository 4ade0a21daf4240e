// =============================================================================
// tb_fv_abort.sv : random requests and acknowledges for the abort sequencer
// =============================================================================

module tb_fv_abort;
  import ak_pkg::*;
  import ak_sched_pkg::*;

  localparam int unsigned WATCHDOG = 40000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic [NUM_ABORT_SRC-1:0]              req_valid;
  logic [NUM_ABORT_SRC-1:0]              req_group;
  logic [NUM_ABORT_SRC-1:0][EPOCH_W-1:0] req_epoch;
  logic [              1:0][EPOCH_W-1:0] epoch;
  logic [              1:0]              miss;
  logic [ NUM_KILL_ACK-1:0]              kill_ack;

  ak_fv_abort dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(req_valid),
      .i_req_group(req_group),
      .i_req_epoch(req_epoch),
      .i_epoch    (epoch),
      .i_miss     (miss),
      .i_kill_ack (kill_ack)
  );

  int unsigned rounds;
  int unsigned cycles;
  int unsigned sequences;

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Acknowledge delays
  int unsigned ack_delay[NUM_KILL_ACK];

  always @(posedge clk) begin
    if (dut.first.valid) begin
      sequences <= sequences + 1;
      for (int g = 0; g < 2; g++) if (dut.first.groups[g]) epoch[g] <= epoch[g] + 1'b1;
      for (int a = 0; a < NUM_KILL_ACK; a++) begin
        ack_delay[a] = chance(20) ? KILL_ACK_MAX : $urandom % (KILL_ACK_MAX + 1);
      end
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_KILL_ACK; a++) begin
      kill_ack[a] = dut.kill.valid && dut.kill_len_r >= 6'(ack_delay[a]);
    end
  end

  initial begin
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20000;
    rst_n     = 1'b0;
    req_valid = '0;
    req_group = '0;
    req_epoch = '0;
    epoch     = '0;
    miss      = '0;
    sequences = 0;
    for (int a = 0; a < NUM_KILL_ACK; a++) ack_delay[a] = 1;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycles = 0; cycles < rounds; cycles++) begin
      @(negedge clk);
      for (int k = 0; k < NUM_ABORT_SRC; k++) begin
        req_valid[k] = chance(4);
        req_group[k] = 1'($urandom);
        req_epoch[k] = chance(80) ? epoch[req_group[k]] : EPOCH_W'($urandom);
      end
      miss = chance(2) ? 2'($urandom) : 2'b00;
    end
    $display("tb_fv_abort: %0d cycles, %0d sequences", rounds, sequences);
    if (sequences == 0) $error("tb_fv_abort: no abort sequence ran");
    $finish;
  end

  int unsigned watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG + rounds) begin
      $error("tb_fv_abort: watchdog expired after %0d cycles", watchdog);
      $finish;
    end
  end

endmodule
