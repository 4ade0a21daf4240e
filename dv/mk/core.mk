# =============================================================================
# core.mk : reset from a fixed start state in the Verilator build
# =============================================================================

RESET_INIT_DIR   := build/reset_init
RESET_INIT_BIN   := $(RESET_INIT_DIR)/obj/Vtb
RESET_INIT_START ?= 1

.PHONY: reset-init-build reset-init-run

# Every variable starts from the value that +verilator+rand+reset sets, so a
# flop that relies on its initial value shows. The build is shared by the
# runs, which may start together, so it is made under a lock.
$(RESET_INIT_BIN): $(shell cat rtl/ak_top.f 2>/dev/null) dv/unit/top/tb_reset_init.sv
	@mkdir -p $(RESET_INIT_DIR)
	@flock $(RESET_INIT_DIR)/.lock bash -c '[[ $@ -nt dv/unit/top/tb_reset_init.sv && -z "$$(find rtl -newer $@ -name "*.sv")" ]] || \
	  $(VERILATOR) --binary --timing --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style -j 4 \
	    -Mdir $(RESET_INIT_DIR)/obj -o Vtb --top-module tb_reset_init -f rtl/ak_top.f dv/unit/top/tb_reset_init.sv \
	    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" > $(RESET_INIT_DIR)/build.log 2>&1 || \
	  { tail -n 20 $(RESET_INIT_DIR)/build.log; exit 1; }'

reset-init-build: $(RESET_INIT_BIN)

# RESET_INIT_START: 0 every flop starts at zero, 1 at one
reset-init-run: $(RESET_INIT_BIN)
	@$(RESET_INIT_BIN) +verilator+rand+reset+$(RESET_INIT_START) +verilator+seed+7 +start=$(RESET_INIT_START)

# The Verilator build above takes two minutes and more on a loaded machine,
# which the runner's per-test limit would count against the first run. The
# runner makes it as a job of its own ahead of the runs that use it.
TEST_PREBUILDS += --prebuild reset_init_build 'top_reset_init_*' \
                  'make --no-print-directory reset-init-build'
