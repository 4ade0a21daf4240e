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

  // Register contents are not reset; a restart loads them. Only x1 to x31
  // are stored, and x0 reads as zero through the read mux.
  logic [XLEN-1:0] regs_r[NUM_CTX][1:31];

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

  logic rs1_bypass;
  logic rs2_bypass;

  assign rs1_bypass = i_rs1 != 5'd0 && i_we && i_wr_ctx == i_rd_ctx && i_rd == i_rs1;
  assign rs2_bypass = i_rs2 != 5'd0 && i_we && i_wr_ctx == i_rd_ctx && i_rd == i_rs2;

  always_comb begin
    o_rs1_val = '0;
    o_rs2_val = '0;
    for (int r = 1; r < 32; r++) begin
      if (i_rs1 == 5'(r)) o_rs1_val = regs_r[i_rd_ctx][r];
      if (i_rs2 == 5'(r)) o_rs2_val = regs_r[i_rd_ctx][r];
    end
    if (rs1_bypass) o_rs1_val = i_wdata;
    if (rs2_bypass) o_rs2_val = i_wdata;
  end

endmodule
