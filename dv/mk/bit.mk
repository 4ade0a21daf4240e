# =============================================================================
# bit.mk : ak_bit synthesis alone and unit tests on more seeds
# =============================================================================

BIT_SEEDS := amber birch cedar dune elm

.PHONY: synth-bit bit-seeds

# Synthesis of ak_bit alone at the slow corner, against the core clock
synth-bit:
	@$(SYNTH) rtl/bit/ak_bit.f ak_bit

# Every unit scenario on every named seed
bit-seeds:
	@failed=0; \
	for scenario in ops random refuse kill reset bounds budget rate; do \
	  for seed in $(BIT_SEEDS); do \
	    if dv/unit/bit/run_case.sh $$scenario $$seed >/dev/null 2>&1; then \
	      echo "PASS bit $$scenario $$seed"; \
	    else \
	      echo "FAIL bit $$scenario $$seed"; failed=1; \
	    fi; \
	  done; \
	done; \
	exit $$failed
