# =============================================================================
# m34.eqy : equivalence of mutant m34's statement with the original
# =============================================================================

[gold]
read_slang rtl/common/ak_pkg.sv rtl/vit/ak_vit_pkg.sv dv/mutants/equiv/m34_gold.sv --top m34_beats
prep -top m34_beats

[gate]
read_slang rtl/common/ak_pkg.sv rtl/vit/ak_vit_pkg.sv dv/mutants/equiv/m34_gate.sv --top m34_beats
prep -top m34_beats

[strategy sat]
use sat
