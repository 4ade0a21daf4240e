// =============================================================================
// m18_gate.sv : butterfly difference of mutant m18, mutated
// =============================================================================

module m18_stage
  import ak_cmac_pkg::*;
(
  input  logic signed [CPLX_W-1:0]   i_z0,
  input  logic signed [CPLX_W-1:0]   i_z2,
  output logic signed [BFLY_W-2:0]   o_u1
);

  assign o_u1 = (BFLY_W + 1)'(i_z0) - (BFLY_W - 1)'(i_z2);

endmodule
