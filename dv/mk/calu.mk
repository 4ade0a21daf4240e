# =============================================================================
# calu.mk : ak_calu sine table, error bounds and synthesis of the unit
# =============================================================================

CALU_BUILD := build/calu

.PHONY: calu-sine calu-sine-check calu-bounds calu-synth

# Regenerate the NCO sine table
calu-sine:
	python3 rtl/calu/gen_sine.py rtl/calu/ak_calu_sine.sv

# The committed table must be what the generator writes
calu-sine-check:
	@mkdir -p $(CALU_BUILD)
	@python3 rtl/calu/gen_sine.py $(CALU_BUILD)/ak_calu_sine.sv
	@cmp $(CALU_BUILD)/ak_calu_sine.sv rtl/calu/ak_calu_sine.sv
	@python3 dv/unit/calu/check_sine.py rtl/calu/ak_calu_sine.sv

# Error bounds of the unit document against double precision, every seed at
# full length; CI runs one short seed
calu-bounds:
	@for seed in amber birch cedar dune elm; do \
	  python3 dv/unit/calu/bounds.py --seed $$seed --count 20000 --spur-runs 40 || exit 1; \
	done

# Synthesis of the unit alone; the synthesis script wants the RAM wrapper in
# the file list, which the unit does not use.
calu-synth:
	@mkdir -p $(CALU_BUILD)
	@cat rtl/calu/ak_calu.f > $(CALU_BUILD)/ak_calu_synth.f
	@echo rtl/common/ak_ram_sp.sv >> $(CALU_BUILD)/ak_calu_synth.f
	@$(SYNTH) $(CALU_BUILD)/ak_calu_synth.f ak_calu

# The unit alone built for the period less the margin, then the timing of that
# netlist with the margin; the endpoints under it are listed in
# $(CALU_BUILD)/timing_margin/ak_calu.ends
.PHONY: calu-margin
calu-margin:
	@mkdir -p $(CALU_BUILD)
	@cat rtl/calu/ak_calu.f > $(CALU_BUILD)/ak_calu_margin.f
	@echo rtl/common/ak_ram_sp.sv >> $(CALU_BUILD)/ak_calu_margin.f
	@$(SYNTH) $(CALU_BUILD)/ak_calu_margin.f ak_calu $(TIMING_MARGIN)
	@$(TIMING) ak_calu $(TIMING_MARGIN) $(BUILD)/infra/synth_margin/ak_calu.v \
	  $(CALU_BUILD)/timing_margin
