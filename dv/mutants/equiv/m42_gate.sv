// =============================================================================
// m42_gate.sv : path metric beats of mutant m42, mutated
// =============================================================================

module m42_beats
  import ak_vit_pkg::*;
(
  input  logic [PM_FLAT_W-1:0]   i_pm,
  output logic [7:0][BEAT_W-1:0] o_pm_beats
);

  assign o_pm_beats = {(8 * BEAT_W + PM_FLAT_W)'(0), i_pm};

endmodule
