// =============================================================================
// tb_review_calu_ack.sv : ALU kill acknowledge held while another group starts
// =============================================================================

`timescale 1ns / 1ps

module tb_review_calu_ack;

  import ak_pkg::*;
  import ak_calu_pkg::*;

  localparam int KILL_CYCLES = 16;
  localparam int ISSUE_AT = 5;
  localparam logic [OP_W-1:0] OP_UNKNOWN = 7'h7F;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   job_valid;
  job_t                                   job;
  logic                                   job_ready;
  logic                                   idle;
  bank_stat_t [NUM_BANK-1:0]              bank_stat;
  strm_req_t  [NUM_APORT-1:0]             strm_req;
  strm_rsp_t  [NUM_APORT-1:0]             strm_rsp;
  strm_ctl_t  [NUM_APORT-1:0]             strm_ctl;
  logic                                   cpl_valid;
  cpl_t                                   cpl;
  kill_t                                  kill;
  logic                                   kill_ack;

  int                                     cycle;
  int                                     errors;

  ak_calu u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_job_valid(job_valid),
      .i_job      (job),
      .o_job_ready(job_ready),
      .o_idle     (idle),
      .i_bank_stat(bank_stat),
      .o_strm_req (strm_req),
      .i_strm_rsp (strm_rsp),
      .o_strm_ctl (strm_ctl),
      .o_cpl_valid(cpl_valid),
      .o_cpl      (cpl),
      .i_cpl_ready(1'b1),
      .i_kill     (kill),
      .o_kill_ack (kill_ack)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Job with no descriptors, refused at its start
  function automatic job_t refused_job(input int group);
    job_t j;
    j       = '0;
    j.unit  = UNIT_CALU;
    j.op    = OP_UNKNOWN;
    j.group = GROUP_W'(group);
    j.ctx   = CTX_W'(group);
    return j;
  endfunction

  task automatic issue(input int group);
    @(negedge clk);
    job_valid = 1'b1;
    job       = refused_job(group);
    while (!job_ready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  initial begin
    cycle     = 0;
    errors    = 0;
    rst_n     = 1'b0;
    job_valid = 1'b0;
    job       = '0;
    bank_stat = '0;
    strm_rsp  = '0;
    kill      = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Group 2's job runs to its completion, so job_r keeps group 2
    issue(2);
    repeat (10) @(negedge clk);
    if (!idle) begin
      $error("the refused job of group 2 did not complete");
      errors++;
    end

    // Kill group 2, held as the scheduler holds it, while group 3 issues
    @(negedge clk);
    kill = '{valid: 1'b1, groups: NUM_GROUP'(1) << 2};
    fork
      begin
        repeat (ISSUE_AT) @(negedge clk);
        issue(3);
      end
      begin
        repeat (2) @(negedge clk);
        for (int k = 2; k < KILL_CYCLES; k++) begin
          if (!kill_ack) begin
            $error("[%0d] kill cycle %0d: acknowledge low with no job of group 2 queued or running",
                   cycle, k);
            errors++;
          end
          @(negedge clk);
        end
      end
    join
    kill = '0;
    repeat (10) @(negedge clk);

    if (errors == 0) begin
      $display("PASS: ALU kill acknowledge held through another group's start");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
