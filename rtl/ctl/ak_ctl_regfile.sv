// =============================================================================
// ak_ctl_regfile.sv : eight flip-flop register banks, one per context
// =============================================================================

module ak_ctl_regfile
  import ak_pkg::*;
(
    input logic i_clk,

    // Read ports, write-through from the write port
    input  logic [CTX_W-1:0] i_rd_ctx,
    input  logic [      4:0] i_rs1,
    input  logic [      4:0] i_rs2,
    output logic [ XLEN-1:0] o_rs1_val,
    output logic [ XLEN-1:0] o_rs2_val,

    // Write port
    input logic             i_we,
    input logic [CTX_W-1:0] i_wr_ctx,
    input logic [      4:0] i_rd,
    input logic [ XLEN-1:0] i_wdata,

    // Context restart
    input logic [NUM_CTX-1:0]           i_restart,
    input logic [NUM_CTX-1:0][XLEN-1:0] i_restart_sp
);

  // Register contents are not reset; a restart loads them
  // Entry 0 of each bank is never written or read, so a read index needs no
  // range check.
  logic [XLEN-1:0] regs_r[NUM_CTX][32];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int r = 1; r < 32; r++) begin
        if (i_restart[c]) begin
          regs_r[c][r] <= (r == 2) ? i_restart_sp[c] : '0;
        end else if (i_we && i_wr_ctx == CTX_W'(c) && i_rd == 5'(r)) begin
          regs_r[c][r] <= i_wdata;
        end
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  always_comb begin
    if (i_rs1 == 5'd0) begin
      o_rs1_val = '0;
    end else if (i_we && i_wr_ctx == i_rd_ctx && i_rd == i_rs1) begin
      o_rs1_val = i_wdata;
    end else begin
      o_rs1_val = regs_r[i_rd_ctx][i_rs1];
    end

    if (i_rs2 == 5'd0) begin
      o_rs2_val = '0;
    end else if (i_we && i_wr_ctx == i_rd_ctx && i_rd == i_rs2) begin
      o_rs2_val = i_wdata;
    end else begin
      o_rs2_val = regs_r[i_rd_ctx][i_rs2];
    end
  end

endmodule
