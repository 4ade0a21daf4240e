# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================

COVERAGE_DIR      := $(BUILD)/coverage
COVERAGE_LISTS    ?= bit,calu,cfg,cmac,ctl,dfe,dma,mem,sched,top,top_smoke,tb,vit
COVERAGE_CI_TESTS ?= dv/tests/coverage_ci.txt
COVERAGE_GOAL     ?= 90
COVERAGE_POINTS   := dv/tests/cover_points.txt

# Figures the CI run set must reach on the run it is chosen from, above the
# goal so that later RTL changes leave a margin
COVERAGE_SELECT_LINES    ?= 97
COVERAGE_SELECT_BRANCHES ?= 95

.PHONY: coverage coverage-ci coverage-select ci-runs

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
	  --jobs $(JOBS) --coverage-lists '$(COVERAGE_LISTS)' --cover-points $(COVERAGE_POINTS) \
	  --coverage-logs $(COVERAGE_DIR)/logs | tee $(COVERAGE_DIR)/runs.txt || true
	$(coverage_report)

# CI subset: the runs of coverage_ci.txt, chosen by coverage-select, and of
# each cover point pattern of the plan the first test, unless the file holds
# one already. A run that fails on the coverage build, unless known_issues.txt
# lists it, a missed goal or cover point, a stale exclusion and missing or
# unparsed counts fail the target.
coverage-ci:
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs $(COVERAGE_DIR)/runs.txt
	@mkdir -p $(COVERAGE_DIR)
	@status=0; \
	AK_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)) python3 dv/scripts/coverage_runs.py \
	  --jobs $(JOBS) --tests $(COVERAGE_CI_TESTS) --cover-points $(COVERAGE_POINTS) --first \
	  --coverage-logs $(COVERAGE_DIR)/logs | tee $(COVERAGE_DIR)/runs.txt || status=1; \
	python3 dv/scripts/coverage_report.py $(COVERAGE_DIR)/data --goal $(COVERAGE_GOAL) \
	  --runs $(COVERAGE_DIR)/runs.txt --cover-points $(COVERAGE_POINTS) \
	  --missed $(COVERAGE_DIR)/missed.txt | tee $(COVERAGE_DIR)/report.txt || status=1; \
	exit $$status

# CI runs: every test of make test on the simulator and the coverage-ci set on
# the coverage build, in one pool of JOBS jobs with the longest runs first,
# then the coverage report. Either set failing fails the target.
ci-runs:
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs $(COVERAGE_DIR)/runs.txt
	@mkdir -p $(COVERAGE_DIR)
	@status=0; \
	python3 dv/run_tests.py --jobs $(JOBS) $(TEST_PREBUILDS) --coverage \
	  --coverage-dir $(COVERAGE_DIR) --tests $(COVERAGE_CI_TESTS) \
	  --cover-points $(COVERAGE_POINTS) --first --coverage-logs $(COVERAGE_DIR)/logs \
	  --runs $(COVERAGE_DIR)/runs.txt || status=1; \
	python3 dv/scripts/coverage_report.py $(COVERAGE_DIR)/data --goal $(COVERAGE_GOAL) \
	  --runs $(COVERAGE_DIR)/runs.txt --cover-points $(COVERAGE_POINTS) \
	  --missed $(COVERAGE_DIR)/missed.txt | tee $(COVERAGE_DIR)/report.txt || status=1; \
	exit $$status

# New CI run set from the per-test counts of the last make coverage, the
# cheapest runs that reach the figures below with every cover point test
coverage-select:
	@python3 dv/scripts/coverage_select.py $(COVERAGE_DIR)/data --runs $(COVERAGE_DIR)/runs.txt \
	  --cover-points $(COVERAGE_POINTS) --lines $(COVERAGE_SELECT_LINES) \
	  --branches $(COVERAGE_SELECT_BRANCHES) --output $(COVERAGE_CI_TESTS)
