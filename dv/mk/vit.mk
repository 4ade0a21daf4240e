# =============================================================================
# vit.mk : ak_vit bit-error rate sweep and synthesis of the unit alone
# =============================================================================

VIT_BUILD := build/vit

.PHONY: vit-ber vit-synth

# The bit-exact model against a whole-block traceback on the same soft
# inputs, every rate through BER 1e-4 with 100 errors or more per point
vit-ber:
	@mkdir -p $(VIT_BUILD)
	@dv/model/build.sh
	@build/model/ak_vit_ber --seed amber --threads 2 | tee $(VIT_BUILD)/ber_sweep.txt

# ak_vit alone at the slow corner, against the core clock
vit-synth:
	@$(SYNTH) rtl/vit/ak_vit.f ak_vit
