// =============================================================================
// m38_gold.sv : NCO rounding step of mutant m38, as in the design
// =============================================================================

module m38_stage (
    input  logic signed [19:0] i_half,
    output logic signed [18:0] o_rounded
);

  localparam int unsigned SUM_W = 33;

  assign o_rounded = (SUM_W - 14)'(i_half >>> 1);

endmodule
