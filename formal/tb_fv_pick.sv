// =============================================================================
// tb_fv_pick.sv : random keys and READY vectors for the pick order
// =============================================================================

module tb_fv_pick;
  import ak_pkg::*;

  localparam int unsigned WATCHDOG = 40000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic [1:0]             ctx_group;
  logic [1:0]             ready;
  logic [1:0]             running;
  logic [1:0]             armed;
  logic [1:0][TIME_W-1:0] abs_deadline;
  logic [1:0][       2:0] period;
  logic [1:0][       2:0] prio;

  ak_fv_pick dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ctx_group(ctx_group),
      .i_ready    (ready),
      .i_running  (running),
      .i_armed    (armed),
      .i_abs      (abs_deadline),
      .i_class    (period),
      .i_prio     (prio)
  );

  int unsigned rounds;
  int unsigned cycles;

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Deadlines near each other, equal, or far apart across the wrap
  function automatic logic [TIME_W-1:0] deadline(input logic [TIME_W-1:0] other);
    case ($urandom % 4)
      0:       return other;
      1:       return other + TIME_W'($urandom % 16) - TIME_W'(8);
      2:       return other + 32'h8000_0000 + TIME_W'($urandom % 4) - TIME_W'(2);
      default: return TIME_W'($urandom);
    endcase
  endfunction

  initial begin
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20000;
    rst_n        = 1'b0;
    ctx_group    = '0;
    ready        = '0;
    running      = '0;
    armed        = '0;
    abs_deadline = '0;
    period       = '0;
    prio         = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycles = 0; cycles < rounds; cycles++) begin
      @(negedge clk);
      if (chance(30)) ready = 2'($urandom);
      if (chance(20)) running = chance(50) ? 2'b00 : (chance(50) ? 2'b01 : 2'b10);
      if (chance(10)) ctx_group = 2'($urandom);
      if (chance(20)) begin
        int g;
        g               = $urandom % 2;
        armed[g]        = chance(70);
        abs_deadline[g] = deadline(abs_deadline[1-g]);
        period[g]       = chance(50) ? period[1-g] : 3'($urandom);
        prio[g]         = chance(50) ? prio[1-g] : 3'($urandom);
      end
    end
    $display("tb_fv_pick: %0d cycles", rounds);
    $finish;
  end

  int unsigned watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG + rounds) begin
      $error("tb_fv_pick: watchdog expired after %0d cycles", watchdog);
      $finish;
    end
  end

endmodule
