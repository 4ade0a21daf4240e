# =============================================================================
# m34.eqy : equivalence of mutant m34's statement with the original
# =============================================================================

[gold]
read_slang dv/mutants/equiv/m34_gold.sv --top m34_stage
prep -top m34_stage

[gate]
read_slang dv/mutants/equiv/m34_gate.sv --top m34_stage
prep -top m34_stage

[strategy sat]
use sat
