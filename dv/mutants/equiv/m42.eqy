# =============================================================================
# m42.eqy : equivalence of mutant m42's statement with the original
# =============================================================================

[gold]
read_slang rtl/common/ak_pkg.sv rtl/vit/ak_vit_pkg.sv dv/mutants/equiv/m42_gold.sv --top m42_beats
prep -top m42_beats

[gate]
read_slang rtl/common/ak_pkg.sv rtl/vit/ak_vit_pkg.sv dv/mutants/equiv/m42_gate.sv --top m42_beats
prep -top m42_beats

[strategy sat]
use sat

# One partition for the whole bus rather than one per bit
[collect m42_beats]
group *
