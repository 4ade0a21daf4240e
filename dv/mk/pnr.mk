# =============================================================================
# pnr.mk : unit layouts and gate-level runs of the synthesized netlist
# =============================================================================

GATE_NETLIST ?= $(BUILD)/infra/synth/$(TOP).v
GATE_CELLS   := $(filter-out %/dff.v,$(wildcard $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7/verilog/stdcell/*.v))
GATE_MACROS  := syn/macros/fakeram7_2048x39.sv syn/macros/fakeram7_256x32.sv \
                syn/macros/fakeram7_128x64.sv
GATE_BUILD   := $(BUILD)/gate
GATE_DESIGN   = $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) rtl/common/ak_pkg.sv

# GATE_RTL=1 runs the same tests on the RTL, to tell a netlist fault from a
# testbench fault
ifeq ($(GATE_RTL),1)
GATE_DESIGN   = -f rtl/ak_top.f
GATE_NETLIST  = rtl/ak_top.f
GATE_SIM_FLAGS =
endif
GATE_SOURCES  = --timescale 1ns/1ps $(GATE_DESIGN) -f dv/tb/tb.f dv/gate/ak_gate_pkg.sv \
                dv/gate/tb_gate.sv

# Same framing and seed as tb_fft_capture_full_scale
GATE_FFT_STIM := ofdm --seed 81 --symbols 4 --level 0 --snr 30 --taps 3 --cfo 0.002 --clip 9

.PHONY: gate gate-fft gate-reset gate-netlist-check

# One unit alone, as make pnr-cmac
pnr-%:
	@$(PNR) syn/config.mk $*

gate: gate-reset gate-fft

gate-netlist-check:
	@[[ -f $(GATE_NETLIST) ]] || { echo "gate: $(GATE_NETLIST) not found, run make synth" >&2; exit 1; }
	@[[ -n "$(GATE_CELLS)" ]] || { echo "gate: cell models not found" >&2; exit 1; }

# Reset held from time zero with every register unknown
gate-reset: gate-netlist-check
	@rm -rf $(GATE_BUILD)/reset && mkdir -p $(GATE_BUILD)/reset
	@status=0; \
	$(SIM) $(GATE_SIM_FLAGS) $(GATE_SOURCES) --top tb_gate --seed 5 +no_model \
	  +gate_test=reset_known +seed_name=unknown +out=$(GATE_BUILD)/reset \
	  > $(GATE_BUILD)/reset/sim.log 2>&1 || status=$$?; \
	grep -m 20 -E "^TB RESULT|ERROR|FATAL|error" $(GATE_BUILD)/reset/sim.log; \
	[[ $$status -eq 0 ]] && grep -q "^TB RESULT .* PASS" $(GATE_BUILD)/reset/sim.log

# Capture on port 0, FFT job on CMAC0 and the result read back over APB,
# checked against a double-precision FFT
gate-fft: gate-netlist-check tb-fw
	@rm -rf $(GATE_BUILD)/fft && mkdir -p $(GATE_BUILD)/fft/stim
	@python3 dv/scripts/framing.py $(GATE_FFT_STIM) --out $(GATE_BUILD)/fft/stim
	@status=0; \
	$(SIM) $(GATE_SIM_FLAGS) $(GATE_SOURCES) --top tb_gate --seed 81 +no_model \
	  +gate_test=fft_capture +seed_name=harbour +out=$(GATE_BUILD)/fft \
	  +fw=$(TB_FW_OUT) +stim=$(GATE_BUILD)/fft/stim \
	  > $(GATE_BUILD)/fft/sim.log 2>&1 || status=$$?; \
	grep -m 20 -E "^TB RESULT|ERROR|FATAL|error" $(GATE_BUILD)/fft/sim.log; \
	[[ $$status -eq 0 ]] && grep -q "^TB RESULT .* PASS" $(GATE_BUILD)/fft/sim.log
	@python3 dv/scripts/check_fft.py --min-sqnr 60 $(GATE_BUILD)/fft
