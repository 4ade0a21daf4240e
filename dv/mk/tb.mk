# =============================================================================
# tb.mk : top-level testbench runs, firmware and coverage build
# =============================================================================

SIM          ?= tools/sim
VERILATOR    ?= verilator

TB_FW_SRC    := dv/tests/cases/fw
TB_BUILD     := build/tb
TB_FW_OUT    := $(TB_BUILD)/fw
TB_COV_DIR   := $(TB_BUILD)/coverage

# -----------------------------------------------------------------------------
# Firmware
# -----------------------------------------------------------------------------

RV_CC        := riscv64-unknown-elf-gcc
RV_OBJCOPY   := riscv64-unknown-elf-objcopy
RV_FLAGS     := -march=rv32imc -mabi=ilp32 -Os -ffreestanding -fno-builtin -nostdlib \
                -nostartfiles -mno-relax -msmall-data-limit=0 -Wall -Wextra -Werror \
                -I$(TB_FW_SRC) -T $(TB_FW_SRC)/ak_fw.ld
TB_FW_DEPS   := $(TB_FW_SRC)/crt0.S $(TB_FW_SRC)/ak_fw.ld $(TB_FW_SRC)/ak_isa.h $(TB_FW_SRC)/ak_fw.h
TB_FW_PROGS  := $(basename $(notdir $(filter-out %/crt0.S,$(wildcard $(TB_FW_SRC)/*.c $(TB_FW_SRC)/*.S))))
TB_FW_HEX    := $(foreach prog,$(TB_FW_PROGS),$(TB_FW_OUT)/$(prog).itcm.hex $(TB_FW_OUT)/$(prog).dtcm.hex)

# Tests build in parallel, so every output is written under a temporary name
# and renamed into place.
$(TB_FW_OUT)/%.elf: $(TB_FW_SRC)/%.c $(TB_FW_DEPS)
	@mkdir -p $(@D)
	$(RV_CC) $(RV_FLAGS) -o $@.$$$$.tmp $(TB_FW_SRC)/crt0.S $< && mv -f $@.$$$$.tmp $@

$(TB_FW_OUT)/%.elf: $(TB_FW_SRC)/%.S $(TB_FW_DEPS)
	@mkdir -p $(@D)
	$(RV_CC) $(RV_FLAGS) -o $@.$$$$.tmp $(TB_FW_SRC)/crt0.S $< && mv -f $@.$$$$.tmp $@

$(TB_FW_OUT)/%.itcm.hex: $(TB_FW_OUT)/%.elf
	$(RV_OBJCOPY) -O binary -j .text $< $@.$$$$.bin && truncate -s %4 $@.$$$$.bin && \
	  od -An -v -tx4 -w4 $@.$$$$.bin > $@.$$$$.tmp && rm -f $@.$$$$.bin && mv -f $@.$$$$.tmp $@

$(TB_FW_OUT)/%.dtcm.hex: $(TB_FW_OUT)/%.elf
	$(RV_OBJCOPY) -O binary -j .data $< $@.$$$$.bin && truncate -s %4 $@.$$$$.bin && \
	  od -An -v -tx4 -w4 $@.$$$$.bin > $@.$$$$.tmp && rm -f $@.$$$$.bin && mv -f $@.$$$$.tmp $@

.SECONDARY: $(TB_FW_PROGS:%=$(TB_FW_OUT)/%.elf)

.PHONY: tb-fw tb-run coverage-build tb-coverage

tb-fw: $(TB_FW_HEX)

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# The port-only top has no retire trace; the testbench then reads it as idle.
TB_DUT       := $(if $(wildcard rtl/ak_top.f),-f rtl/ak_top.f,rtl/common/ak_pkg.sv rtl/top/ak_top.sv)
TB_SHELL     ?= $(if $(shell grep -l retire_trace rtl/top/ak_top.sv 2>/dev/null),0,1)
TB_CAPTURE   ?= $(if $(shell grep -l capture_trace rtl/top/ak_top.sv 2>/dev/null),1,0)
TB_MODEL_SRC := $(if $(wildcard dv/model/ak_model.f),-f dv/model/ak_model.f)
TB_DEFINES   := $(if $(filter 1,$(TB_SHELL)),+define+AK_TB_SHELL) \
                $(if $(TB_MODEL_SRC),+define+AK_TB_MODEL) \
                $(if $(filter 1,$(TB_CAPTURE)),$(if $(filter 0,$(TB_SHELL)),+define+AK_TB_CAPTURE))
TB_BENCH     := --timescale 1ns/1ps $(TB_DUT) $(TB_DEFINES) -f dv/tb/tb.f
TB_SOURCES   := $(TB_BENCH) $(TB_MODEL_SRC)

# The simulator takes the model as the shared library of dv/model, built once
# under its lock, because compiling its C++ took about 20 of the 25 CPU
# seconds of a short run. Coverage builds still take the sources.
TB_MODEL_LIB := $(abspath build/model/libak_model.so)
ifeq ($(TB_MODEL_SRC)$(AK_COVERAGE_DIR),$(TB_MODEL_SRC))
TB_SIM_INPUT  = $(if $(TB_MODEL_SRC),--dpi-lib $(TB_MODEL_LIB)) $(TB_BENCH)
TB_MODEL_MAKE = $(if $(TB_MODEL_SRC),dv/model/build.sh $(TB_MODEL_LIB))
else
TB_SIM_INPUT  = $(TB_SOURCES)
TB_MODEL_MAKE =
endif
TEST_PREBUILDS += --prebuild model_lib 'tb_*' 'dv/model/build.sh $(TB_MODEL_LIB)'

# -----------------------------------------------------------------------------
# One test run
# -----------------------------------------------------------------------------

# TB_TEST names the test class, TB_NAME the run folder. TB_STIM holds the
# framing arguments, several sets separated by '+', TB_GEN the arguments of a
# random program built into the run folder, TB_DETECT the arguments of
# dv/tests/cases/tb/detect_stim.py, TB_CHECK a command run on the
# folder after a pass, and TB_INIT a seed for a random start state of the
# design.
TB_TEST      ?= apb_mem
TB_SEED      ?= 1
TB_SEED_NAME ?= default
TB_NAME      ?= $(TB_TEST)-$(TB_SEED_NAME)
TB_STIM      ?=
TB_CHECK     ?=
TB_INIT      ?=
TB_GEN       ?=
TB_DETECT    ?=
TB_ARGS      ?=
TB_RUN       := $(TB_BUILD)/run/$(TB_NAME)

# TB_ENGINE=coverage runs the Verilator build of coverage-build instead of the
# simulator and leaves the counts in the run folder.
TB_ENGINE    ?= sim
ifeq ($(TB_ENGINE),coverage)
TB_COMMAND    = $(TB_COV_DIR)/Vtb +verilator+seed+$(TB_SEED) \
                $(if $(TB_INIT),+verilator+rand+reset+2) \
                +verilator+coverage+file+$(TB_RUN)/coverage.dat
else
TB_COMMAND    = $(SIM) $(if $(TB_INIT),--random-init $(TB_INIT) ak_top) $(TB_SIM_INPUT) --top tb \
                --seed $(TB_SEED)
endif

tb-run: tb-fw
	@rm -rf $(TB_RUN) && mkdir -p $(TB_RUN)/stim
	@IFS='+' read -ra sets <<< "$(TB_STIM)"; \
	for set in "$${sets[@]}"; do \
	  [[ -z "$${set// }" ]] || python3 dv/scripts/framing.py $$set --out $(TB_RUN)/stim; \
	done
	$(if $(TB_DETECT),python3 dv/tests/cases/tb/detect_stim.py $(TB_DETECT) --out $(TB_RUN)/stim > $(TB_RUN)/stim.log)
	$(if $(TB_GEN),python3 dv/scripts/rand_program.py $(TB_GEN) --out $(TB_RUN)/rand.S && \
	  $(RV_CC) $(RV_FLAGS) -o $(TB_RUN)/rand.elf $(TB_RUN)/rand.S && \
	  $(RV_OBJCOPY) -O binary -j .text $(TB_RUN)/rand.elf $(TB_RUN)/rand.bin && \
	  truncate -s %4 $(TB_RUN)/rand.bin && od -An -v -tx4 -w4 $(TB_RUN)/rand.bin > $(TB_RUN)/rand.itcm.hex)
	@$(if $(filter sim,$(TB_ENGINE)),$(TB_MODEL_MAKE),true)
	@echo "sim: $(TB_NAME) log in $(TB_RUN)/sim.log"
	@status=0; \
	$(TB_COMMAND) +test=$(TB_TEST) +seed_name=$(TB_SEED_NAME) +out=$(TB_RUN) \
	  +fw=$(TB_FW_OUT) +stim=$(TB_RUN)/stim $(TB_ARGS) > $(TB_RUN)/sim.log 2>&1 || status=$$?; \
	grep -m 20 -E "^TB RESULT|ERROR|FATAL|error" $(TB_RUN)/sim.log; \
	[[ $$status -eq 0 ]] && grep -q "^TB RESULT .* PASS" $(TB_RUN)/sim.log
	$(if $(TB_CHECK),$(TB_CHECK) $(TB_RUN))

# -----------------------------------------------------------------------------
# Coverage build
# -----------------------------------------------------------------------------

# Same testbench and design in Verilator, with line, branch and cover-point
# counts. Runs use tb-run with TB_ENGINE=coverage. The generated functions are
# split and compiled without optimization, because at the default level the
# C++ compiler took over half an hour on the largest files.
coverage-build:
	@rm -rf $(TB_COV_DIR) && mkdir -p $(TB_COV_DIR)
	$(VERILATOR) --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
	  -Wno-lint -Wno-style -j $(shell nproc) --output-split 20000 --output-split-cfuncs 2000 \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Mdir $(TB_COV_DIR) -o Vtb \
	  --top-module tb $(TB_SOURCES) > $(TB_COV_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(TB_COV_DIR)/build.log; exit 1; }
	@echo "coverage-build: $(TB_COV_DIR)/Vtb"

# Every test of tb.list on the coverage build, then one merged data file and
# an annotated copy of the sources. A failing run is reported and its counts
# are still merged.
tb-coverage:
	@[[ -x $(TB_COV_DIR)/Vtb ]] || { echo "tb-coverage: run make coverage-build first" >&2; exit 1; }
	@rm -f $(TB_BUILD)/run/tb_*/coverage.dat
	@grep -v '^#' dv/tests/lists/tb.list | sed 's/^[^:]*: //' | \
	  xargs -d '\n' -P $(shell nproc) -I{} bash -c '{} TB_ENGINE=coverage > /dev/null 2>&1 || echo "tb-coverage: failed: {}"'
	verilator_coverage --write $(TB_COV_DIR)/merged.dat --write-info $(TB_COV_DIR)/merged.info \
	  --annotate $(TB_COV_DIR)/annotated $(TB_BUILD)/run/tb_*/coverage.dat
