// =============================================================================
// ak_ram_sp.sv : single-port RAM wrapper, no write mask
// =============================================================================

module ak_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned AW    = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_ce,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // Behavioural array. Synthesis maps the supported sizes to macros.
  logic [WIDTH-1:0] mem_r[DEPTH];

  // Read data is unknown after a cycle without i_ce, as on the macros, and
  // is left as it was by a write.
  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
