# =============================================================================
# m38.eqy : equivalence of mutant m38's statement with the original
# =============================================================================

[gold]
read_slang dv/mutants/equiv/m38_gold.sv --top m38_stage
prep -top m38_stage

[gate]
read_slang dv/mutants/equiv/m38_gate.sv --top m38_stage
prep -top m38_stage

[strategy sat]
use sat
