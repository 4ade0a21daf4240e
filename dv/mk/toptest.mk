# =============================================================================
# toptest.mk : long top-level testbench runs outside CI
# =============================================================================

.PHONY: tb-long

# Longer and wider versions of the tb.list feature tests on more seeds, run
# one after another; the first failure stops the target
TB_LONG_SEEDS ?= 301 302 303 304

tb-long:
	@set -e; for seed in $(TB_LONG_SEEDS); do \
	  $(MAKE) -s tb-run TB_NAME=long_agen_$$seed TB_TEST=agen TB_SEED_NAME=long$$seed TB_SEED=$$seed \
	    TB_ARGS="+rounds=8 +max_cycles=2000000"; \
	  $(MAKE) -s tb-run TB_NAME=long_bounds_$$seed TB_TEST=agen_bounds TB_SEED_NAME=long$$seed TB_SEED=$$seed; \
	  $(MAKE) -s tb-run TB_NAME=long_cmac_both_$$seed TB_TEST=cmac_ops TB_SEED_NAME=long$$seed TB_SEED=$$seed \
	    TB_ARGS="+unit=2 +units_built=3"; \
	  $(MAKE) -s tb-run TB_NAME=long_preempt_$$seed TB_TEST=preempt TB_SEED_NAME=long$$seed TB_SEED=$$seed \
	    TB_ARGS="+span=512 +max_cycles=2000000"; \
	  $(MAKE) -s tb-run TB_NAME=long_dfe_$$seed TB_TEST=dfe_detect TB_SEED_NAME=long$$seed TB_SEED=$$seed \
	    TB_ARGS=+sample_jitter=4; \
	done
