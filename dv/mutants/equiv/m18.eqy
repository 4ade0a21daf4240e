# =============================================================================
# m18.eqy : equivalence of mutant m18's statement with the original
# =============================================================================

[gold]
read_slang rtl/common/ak_pkg.sv rtl/cmac/ak_cmac_pkg.sv dv/mutants/equiv/m18_gold.sv --top m18_stage
prep -top m18_stage

[gate]
read_slang rtl/common/ak_pkg.sv rtl/cmac/ak_cmac_pkg.sv dv/mutants/equiv/m18_gate.sv --top m18_stage
prep -top m18_stage

[strategy sat]
use sat
