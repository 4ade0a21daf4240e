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
	  for kind in demap bit vit_chain; do \
	    $(MAKE) -s tb-run TB_NAME=long_preempt_$${kind}_$$seed TB_TEST=preempt TB_SEED_NAME=long$$seed \
	      TB_SEED=$$seed TB_ARGS="+$$kind +span=512 +units_built=31 +halt_preempt +max_cycles=2000000 \
	      $$([[ $$kind == vit_chain ]] && echo +chain_least_steps=80)"; \
	  done; \
	  $(MAKE) -s tb-run TB_NAME=long_dma_$$seed TB_TEST=dma TB_SEED_NAME=long$$seed TB_SEED=$$seed \
	    TB_ARGS="+units_built=63 +moves=24 +axi_ready_pct=10 +axi_latency_max=80 +max_cycles=2000000"; \
	  $(MAKE) -s tb-run TB_NAME=long_dfe_$$seed TB_TEST=dfe_detect TB_SEED_NAME=long$$seed TB_SEED=$$seed \
	    TB_ARGS=+sample_jitter=4; \
	  for framing in ofdm nb; do \
	    for mode in detect false gate; do \
	      $(MAKE) -s tb-run TB_NAME=long_framing_$${framing}_$${mode}_$$seed TB_TEST=dfe_framing \
	        TB_SEED_NAME=long$$seed TB_SEED=$$seed TB_ARGS="+sample_period=$$([[ $$framing == nb ]] && echo 12 || echo 9)" \
	        TB_DETECT="--framing $$framing --mode $$mode --seed $$seed --snr $$([[ $$mode == detect ]] && echo 20,6,3 || echo 10)"; \
	    done; \
	  done; \
	done
