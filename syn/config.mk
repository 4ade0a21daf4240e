# =============================================================================
# config.mk : OpenROAD flow settings for one Angklung-BBP unit
# =============================================================================

# The unit is chosen on the command line, as UNIT=cmac for ak_cmac
UNIT ?= cfg

export DESIGN_NAME     = ak_$(UNIT)
export DESIGN_NICKNAME = ak_$(UNIT)
export PLATFORM        = asap7

# The netlist comes from synthesis, not from the flow's own synthesis step
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)
export SDC_FILE        = $(DESIGN_HOME)/syn/ak_top.sdc

# The reset port is timed from clock tree synthesis on, once placement has
# buffered its fan-out
export PRE_CTS_TCL     = $(DESIGN_HOME)/syn/reset_delay.tcl

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export GDS_ALLOW_EMPTY  = fakeram.*
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Reduced sizes
# -----------------------------------------------------------------------------

# ak_mem is laid out with four of its 16 banks (16 of the 64 macros), because
# the full size does not finish layout on the shared machine. The sub-bank
# map, crossbar ports and address generators stay as they are.
ifeq ($(UNIT),mem)
export VERILOG_TOP_PARAMS = BANKS 4
endif

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------

# ak_mem_scalar has 736 ports around 77 um2 of cells, so its die is sized for
# the pins: 50 % utilization would give a perimeter under the 71 um they need.
ifeq ($(UNIT),mem_scalar)
export DIE_AREA         = 0 0 24 24
export CORE_AREA        = 1 1 23 23
else
export CORE_UTILIZATION = 50
endif
export PLACE_DENSITY    = 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Hold is repaired with 20 ps to spare up to global routing, because detailed
# routing moves early paths at BC by a few picoseconds
export HOLD_SLACK_MARGIN = 20

