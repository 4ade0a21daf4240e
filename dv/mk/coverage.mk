# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================

COVERAGE_DIR   := $(BUILD)/coverage
COVERAGE_LISTS ?= bit,calu,cfg,cmac,ctl,dfe,dma,mem,sched,top,top_smoke,tb,vit
COVERAGE_GOAL  ?= 90

.PHONY: coverage

# Every unit and top-level test of the lists, each simulation on a shared
# coverage build; runs that fail there are listed and still counted
coverage:
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs && mkdir -p $(COVERAGE_DIR)
	@AK_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)) python3 dv/run_tests.py --jobs $(JOBS) \
	  --lists '$(COVERAGE_LISTS)' --logs $(COVERAGE_DIR)/logs --timeout 1200 \
	  | tee $(COVERAGE_DIR)/runs.txt || true
	@python3 dv/scripts/coverage_report.py $(COVERAGE_DIR)/data --goal $(COVERAGE_GOAL) \
	  --missed $(COVERAGE_DIR)/missed.txt | tee $(COVERAGE_DIR)/report.txt
