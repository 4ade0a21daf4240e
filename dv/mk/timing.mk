# =============================================================================
# timing.mk : late paths of the whole design, grouped by unit
# =============================================================================

TIMING_MARGIN ?= 278

.PHONY: timing

# Reads the netlist of make synth; the margin is a tenth of the period
timing:
	@$(TIMING) $(TOP) $(TIMING_MARGIN)
	@python3 syn/path_groups.py --margin $(TIMING_MARGIN) $(BUILD)/timing/$(TOP).ends \
	  | tee $(BUILD)/timing/$(TOP).groups
