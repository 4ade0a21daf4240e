# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================

COVERAGE_DIR      := $(BUILD)/coverage
COVERAGE_LISTS    ?= bit,calu,cfg,cmac,ctl,dfe,dma,mem,sched,top,top_smoke,tb,vit
COVERAGE_CI_LISTS ?= bit,calu,cfg,cmac,ctl,dfe,dma,mem,sched,vit
COVERAGE_GOAL     ?= 90
COVERAGE_POINTS   := dv/tests/cover_points.txt

.PHONY: coverage coverage-ci

# Runs that fail on the coverage build are listed in runs.txt and their
# counts are still taken. The report fails on a missed goal or cover point,
# and on missing or unparsed counts.
define coverage_report
	@python3 dv/scripts/coverage_report.py $(COVERAGE_DIR)/data --goal $(COVERAGE_GOAL) \
	  --runs $(COVERAGE_DIR)/runs.txt --cover-points $(COVERAGE_POINTS) \
	  --missed $(COVERAGE_DIR)/missed.txt | tee $(COVERAGE_DIR)/report.txt
endef

# Every unit and top-level list
coverage:
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs $(COVERAGE_DIR)/runs.txt
	@mkdir -p $(COVERAGE_DIR)
	@AK_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)) python3 dv/scripts/coverage_runs.py \
	  --jobs $(JOBS) --lists '$(COVERAGE_LISTS)' --cover-points $(COVERAGE_POINTS) \
	  --logs $(COVERAGE_DIR)/logs | tee $(COVERAGE_DIR)/runs.txt || true
	$(coverage_report)

# CI subset: the unit lists whole, and of each cover point pattern of the
# plan the first test, unless a unit list holds one already. A missed goal or
# cover point is reported as known, and passes, while known_issues.txt lists
# coverage_ci, as for a listed test in make test. Missing or unparsed counts
# always fail.
coverage-ci:
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs $(COVERAGE_DIR)/runs.txt
	@mkdir -p $(COVERAGE_DIR)
	@AK_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)) python3 dv/scripts/coverage_runs.py \
	  --jobs $(JOBS) --lists '$(COVERAGE_CI_LISTS)' --cover-points $(COVERAGE_POINTS) --first \
	  --logs $(COVERAGE_DIR)/logs | tee $(COVERAGE_DIR)/runs.txt || true
	@status=0; \
	python3 dv/scripts/coverage_report.py $(COVERAGE_DIR)/data --goal $(COVERAGE_GOAL) \
	  --runs $(COVERAGE_DIR)/runs.txt --cover-points $(COVERAGE_POINTS) \
	  --missed $(COVERAGE_DIR)/missed.txt > $(COVERAGE_DIR)/report.txt 2>&1 || status=$$?; \
	cat $(COVERAGE_DIR)/report.txt; \
	if [[ $$status -eq 1 ]] && grep -q '^coverage_ci:' dv/tests/known_issues.txt; then \
	  echo "KNOWN coverage_ci: $$(grep '^coverage_ci:' dv/tests/known_issues.txt | cut -d: -f2-)"; \
	  status=0; \
	fi; \
	exit $$status
