# =============================================================================
# cmac.mk : ak_cmac twiddle table, FFT SQNR and timing margin
# =============================================================================

CMAC_BUILD := build/cmac

.PHONY: sqnr cmac-twiddle cmac-twiddle-check

# FFT SQNR of the RTL at every size and scaling point, failing below 60 dB
sqnr:
	@mkdir -p $(CMAC_BUILD)
	@python3 dv/unit/cmac/sqnr.py --out $(CMAC_BUILD)/sqnr | tee $(CMAC_BUILD)/sqnr.txt

# Regenerate the twiddle table
cmac-twiddle:
	python3 rtl/cmac/gen_twiddle.py rtl/cmac/ak_cmac_twiddle.sv

# The committed table must be what the generator writes
cmac-twiddle-check:
	@mkdir -p $(CMAC_BUILD)
	@python3 rtl/cmac/gen_twiddle.py $(CMAC_BUILD)/ak_cmac_twiddle.sv
	@cmp $(CMAC_BUILD)/ak_cmac_twiddle.sv rtl/cmac/ak_cmac_twiddle.sv
	@python3 dv/unit/cmac/check_twiddle.py rtl/cmac/ak_cmac_twiddle.sv

# The cluster alone built for the period less the margin, then the timing of
# that netlist with the margin; the endpoints under it are listed in
# $(CMAC_BUILD)/timing_margin/ak_cmac.ends. The synthesis script wants the RAM
# wrapper in the file list, which the unit does not use.
.PHONY: cmac-margin
cmac-margin:
	@mkdir -p $(CMAC_BUILD)
	@cat rtl/cmac/cmac.f > $(CMAC_BUILD)/ak_cmac_margin.f
	@echo rtl/common/ak_ram_sp.sv >> $(CMAC_BUILD)/ak_cmac_margin.f
	@$(SYNTH) $(CMAC_BUILD)/ak_cmac_margin.f ak_cmac $(TIMING_MARGIN)
	@$(TIMING) ak_cmac $(TIMING_MARGIN) $(BUILD)/infra/synth_margin/ak_cmac.v \
	  $(CMAC_BUILD)/timing_margin
