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

# Whole design built for the period less the margin; its slack at the real
# clock falls under the margin only where the logic cannot reach it
.PHONY: synth-margin
synth-margin:
	@$(SYNTH) $(TOP_F) $(TOP) $(TIMING_MARGIN)

# The same list for the netlist of make synth-margin
.PHONY: timing-margin
timing-margin:
	@$(TIMING) $(TOP) $(TIMING_MARGIN) $(BUILD)/infra/synth_margin/$(TOP).v $(BUILD)/timing_margin
	@python3 syn/path_groups.py --margin $(TIMING_MARGIN) $(BUILD)/timing_margin/$(TOP).ends \
	  | tee $(BUILD)/timing_margin/$(TOP).groups
