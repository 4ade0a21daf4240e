# =============================================================================
# dma.mk : ak_dma synthesis alone and long random runs
# =============================================================================

DMA_BUILD := build/dma

.PHONY: dma-synth dma-seeds

# The synthesis script swaps the RAM wrapper and so needs it in the list,
# although ak_dma has no RAM.
dma-synth:
	@$(SYNTH) rtl/dma/ak_dma.f ak_dma

# Many seeds of the random tests, with errors, faults and kills
dma-seeds:
	@for seed in $$(seq 101 140); do \
	  tools/sim -f dv/unit/dma/tb_dma.f --top tb_dma --seed $$seed +test=random +err=3 +fault=5 \
	    +ready=$$((30 + seed % 60)) +seed_name=s$$seed | grep 'TB RESULT' || exit 1; \
	  tools/sim -f dv/unit/dma/tb_dma.f --top tb_dma --seed $$seed +test=kills +err=2 +fault=3 \
	    +seed_name=s$$seed | grep 'TB RESULT' || exit 1; \
	done
