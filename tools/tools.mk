# =============================================================================
# tools.mk : tool names and commands used by the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation, elaboration check, synthesis
# -----------------------------------------------------------------------------

SIM         := tools/sim
ELAB        := tools/elab
SYNTH       := tools/synth.sh
TIMING      := tools/timing.sh
PNR         := tools/pnr.sh
TOOLS_CHECK := tools/check

SIM_TOOL    := poppy
SYNTH_TOOL  := gatesyn
PNR_TOOL    := laypnr
EQUIV_TOOL  := eqcheck

# -----------------------------------------------------------------------------
# Open tools
# -----------------------------------------------------------------------------

VERILATOR   := verilator
SLANG       := slang
VERIBLE_FMT := verible-verilog-format
RUMUR       := rumur
SBY         := sby

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------

# The cell models' delays and timing checks are left out; the netlist runs
# with zero delay from unknown values
GATE_SIM_FLAGS := -nospecify
