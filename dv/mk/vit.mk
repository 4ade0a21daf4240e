# =============================================================================
# vit.mk : ak_vit bit-error rate sweep and synthesis of the unit alone
# =============================================================================

VIT_BUILD := build/vit

.PHONY: vit-ber vit-synth

# Every puncturing rate at three Eb/N0 points, 50 blocks of 1,000 bits each
vit-ber:
	@mkdir -p $(VIT_BUILD)
	@python3 dv/unit/vit/ber.py $(VIT_BUILD)/ber_sweep --blocks 50 | tee $(VIT_BUILD)/ber_sweep.txt

# ak_vit alone at the slow corner, against the core clock
vit-synth:
	@$(SYNTH) rtl/vit/ak_vit.f ak_vit
