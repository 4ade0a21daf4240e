// =============================================================================
// ak_bit_lfsr.sv : 32-step GF(2) matrix for the LFSR and CRC
// =============================================================================

module ak_bit_lfsr
  import ak_pkg::*;
  import ak_bit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Build from the feedback vector
    input  logic        i_build,
    input  logic [31:0] i_base,
    output logic        o_ready,

    // Row form: out[i] = parity(M[i] & v)
    input  logic [31:0] i_row_vec,
    output logic [31:0] o_row_out,

    // Column form: out = XOR of M[i] over the set bits i of y
    input  logic [31:0] i_col_vec,
    output logic [31:0] o_col_out
);

  localparam int unsigned ROWS_PER_CYCLE = 4;
  localparam int unsigned GROUPS = 32 / ROWS_PER_CYCLE;

  logic [31:0][31:0] mat_r;
  logic [31:0]       base_r;
  logic [ 3:0]       group_r;
  logic              building_r;
  logic              ready_r;

  // One step of the recurrence, M[i+1] = (M[i] << 1) ^ (M[i][31] ? base : 0)
  function automatic logic [31:0] advance(input logic [31:0] row, input logic [31:0] base);
    return {row[30:0], 1'b0} ^ (row[31] ? base : 32'd0);
  endfunction

  // ===========================================================================
  // Build, four rows per cycle
  // ===========================================================================

  logic [ROWS_PER_CYCLE-1:0][31:0] group_rows;
  logic [              31:0]       last_row;

  always_comb begin
    logic [31:0] row;
    last_row = '0;
    for (int g = 1; g < GROUPS; g++) begin
      if (group_r == 4'(g)) begin
        last_row = mat_r[ROWS_PER_CYCLE*g-1];
      end
    end
    row = (group_r == '0) ? base_r : advance(last_row, base_r);
    for (int r = 0; r < ROWS_PER_CYCLE; r++) begin
      group_rows[r] = row;
      row           = advance(row, base_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      building_r <= 1'b0;
      ready_r    <= 1'b0;
      group_r    <= '0;
    end else if (i_build) begin
      building_r <= 1'b1;
      ready_r    <= 1'b0;
      group_r    <= '0;
    end else if (building_r) begin
      group_r <= group_r + 1'b1;
      if (group_r == 4'(GROUPS - 1)) begin
        building_r <= 1'b0;
        ready_r    <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_build) begin
      base_r <= i_base;
    end
    if (building_r) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (group_r == 4'(g)) begin
          for (int r = 0; r < ROWS_PER_CYCLE; r++) begin
            mat_r[ROWS_PER_CYCLE*g+r] <= group_rows[r];
          end
        end
      end
    end
  end

  assign o_ready = ready_r;

  // ===========================================================================
  // Products
  // ===========================================================================

  always_comb begin
    o_col_out = '0;
    for (int i = 0; i < 32; i++) begin
      o_row_out[i] = ^(mat_r[i] & i_row_vec);
      if (i_col_vec[i]) begin
        o_col_out = o_col_out ^ mat_r[i];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_build_while_building :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_build |-> !building_r);

endmodule
