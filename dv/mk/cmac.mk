# =============================================================================
# cmac.mk : ak_cmac twiddle table and FFT SQNR measurement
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
