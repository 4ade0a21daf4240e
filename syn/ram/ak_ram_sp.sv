// =============================================================================
// ak_ram_sp.sv : RAM wrapper mapped to ASAP7 fakeram macros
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

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned MAX_FLOPS = 4096;
  localparam int unsigned WIDE_WIDTH = 39;
  localparam int unsigned PAD_WIDTH = (WIDTH < WIDE_WIDTH) ? WIDE_WIDTH - WIDTH : 1;

  if (DEPTH == 2048 && WIDTH <= WIDE_WIDTH) begin : g_2048x39

    // ITCM and DTCM halves. The macro is 39 bits wide, the spare bits are
    // written as zero and never read.
    logic [WIDE_WIDTH-1:0] wdata;
    logic [WIDE_WIDTH-1:0] rdata;

    if (WIDTH < WIDE_WIDTH) begin : g_pad
      assign wdata = {{PAD_WIDTH{1'b0}}, i_wdata};
    end else begin : g_full
      assign wdata = i_wdata;
    end

    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32

    // Data bank sub-bank
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );

  end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64

    // Viterbi survivor memory slice
    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );

  end else if (BITS <= MAX_FLOPS) begin : g_flops

    // Small arrays stay in flip-flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end

  end else begin : g_unmapped

    $error("ak_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);

  end

endmodule
