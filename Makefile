# =============================================================================
# Makefile : Angklung-BBP lint, test, elaboration and model runs
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

include tools/tools.mk

TOP_F       := rtl/ak_top.f
TOP         := ak_top
UNIT_DIRS   := $(filter-out rtl/lint/ rtl/top/ rtl/common/,$(wildcard rtl/*/))
UNIT_F      := $(foreach dir,$(UNIT_DIRS),$(firstword $(wildcard \
                 $(dir)$(notdir $(dir:/=)).f $(dir)ak_$(notdir $(dir:/=)).f)))
UNIT_NO_F   := $(foreach dir,$(UNIT_DIRS),$(if $(wildcard $(dir)*.sv),$(if $(wildcard \
                 $(dir)$(notdir $(dir:/=)).f $(dir)ak_$(notdir $(dir:/=)).f),,$(dir))))
JOBS        ?= $(shell nproc)
BUILD       := build

VERILATOR_WAIVERS := rtl/lint/waivers.vlt
SLANG_WAIVERS     := rtl/lint/slang_waivers.f

.PHONY: all ci lint test elab model synth pnr mutants tools-check clean help

all: lint test elab

# CI checks: with -j3, lint and elab run beside the pool of ci-runs
ci: lint elab ci-runs

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# Each shipped build is linted alone: the whole design and every unit that has
# a file list (rtl/<unit>/<unit>.f or ak_<unit>.f). A unit's top is ak_<unit>.
lint:
	@[[ -f $(TOP_F) ]] || { echo "lint: $(TOP_F) not found" >&2; exit 1; }
	@[[ -f $(VERILATOR_WAIVERS) && -f $(SLANG_WAIVERS) ]] || { echo "lint: waiver file missing" >&2; exit 1; }
	@mkdir -p $(BUILD)/lint
	@failed=0; \
	for dir in $(UNIT_NO_F); do echo "FAIL $$dir has RTL but no file list"; failed=1; done; \
	for list in $(TOP_F) $(UNIT_F); do \
	  if [[ $$list == $(TOP_F) ]]; then top=$(TOP); else top=ak_$$(basename $$(dirname $$list)); fi; \
	  if $(VERILATOR) --lint-only -Wall --top-module $$top $(VERILATOR_WAIVERS) -f $$list \
	      >$(BUILD)/lint/$$top.verilator.log 2>&1; then \
	    echo "PASS verilator $$top"; \
	  else \
	    echo "FAIL verilator $$top"; sed -n '1,40p' $(BUILD)/lint/$$top.verilator.log; failed=1; \
	  fi; \
	  if $(SLANG) --quiet -Wextra -Werror --top $$top -f $(SLANG_WAIVERS) -f $$list \
	      >$(BUILD)/lint/$$top.slang.log 2>&1; then \
	    echo "PASS slang $$top"; \
	  else \
	    echo "FAIL slang $$top"; sed -n '1,40p' $(BUILD)/lint/$$top.slang.log; failed=1; \
	  fi; \
	done; \
	exit $$failed

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	@python3 dv/run_tests.py --jobs $(JOBS) $(TEST_PREBUILDS) $(if $(TESTS),--filter '$(TESTS)')

# -----------------------------------------------------------------------------
# Elaboration check by synthesis
# -----------------------------------------------------------------------------

elab:
	@$(ELAB) $(TOP_F) $(TOP)

# -----------------------------------------------------------------------------
# Protocol models, synthesis, mutants (outside CI)
# -----------------------------------------------------------------------------

model:
	@dv/protocol/run_models.sh

synth:
	@$(SYNTH) $(TOP_F) $(TOP)

# Every unit laid out in turn from one configuration (syn/config.mk)
pnr:
	@[[ -f syn/config.mk ]] || { echo "pnr: syn/config.mk not found" >&2; exit 1; }
	@$(PNR) syn/config.mk

mutants:
	@python3 dv/mutants/run.py --jobs $(JOBS)

tools-check:
	@$(TOOLS_CHECK)

clean:
	rm -rf $(BUILD)

help:
	@echo "targets: ci (lint, elab, and test with coverage-ci in one pool), lint test elab coverage-ci, coverage model synth pnr mutants (outside CI), tools-check clean"

# -----------------------------------------------------------------------------
# Area fragments
# -----------------------------------------------------------------------------

include $(wildcard dv/mk/*.mk)
