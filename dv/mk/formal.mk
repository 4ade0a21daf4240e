# =============================================================================
# formal.mk : ownership and scheduler proofs
# =============================================================================

FORMAL_DIR     := formal
FORMAL_BUILD   := build/formal
FORMAL_ALL     := $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
FORMAL_FIRST   := sched_abort sched_pick mem_access mem_own
FORMAL_PROOFS  ?= $(filter $(FORMAL_FIRST),$(FORMAL_ALL)) $(filter-out $(FORMAL_FIRST),$(FORMAL_ALL))
FORMAL_JOBS    ?= 4
FORMAL_TIMEOUT ?= 360
YOSYS          ?= yosys

.PHONY: formal formal-one formal-summary

# Proofs run side by side, the long ones first, at most FORMAL_JOBS at a time,
# and the tasks of one proof run one after another, so the run keeps to
# FORMAL_JOBS cores. Each proof reads its RTL once (formal/<proof>.ys) and
# then runs the tasks of formal/<proof>.sby on that netlist, all within
# FORMAL_TIMEOUT seconds. Every task must end in PASS: a failed or undecided
# property, a proof stopped at the time limit, a tool error or a missing tool
# fails the target. abc hangs with a long TMPDIR, so everything runs with
# TMPDIR=/tmp.
formal:
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) not found" >&2; exit 1; }
	@command -v $(YOSYS) >/dev/null || { echo "formal: $(YOSYS) not found" >&2; exit 1; }
	@[[ -n "$(FORMAL_PROOFS)" ]] || { echo "formal: no proofs in $(FORMAL_DIR)" >&2; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} \
	  $(MAKE) --no-print-directory formal-one PROOF={} || true
	@$(MAKE) --no-print-directory formal-summary

# Status of every task of the last run
formal-summary:
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  echo "$$proof: $$(cat $(FORMAL_BUILD)/$$proof.time 2>/dev/null || echo '?') s"; \
	  tasks=$$(sed -n '/^\[tasks\]/,/^\[/p' $(FORMAL_DIR)/$$proof.sby | grep -v '^\[' | grep -v '^ *$$'); \
	  for task in $$tasks; do \
	    status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$${proof}_$$task/status 2>/dev/null || true); \
	    if [[ -z "$$status" ]] && grep -q '^TIMEOUT' $(FORMAL_BUILD)/$$proof.log 2>/dev/null; then \
	      status=TIMEOUT; \
	    fi; \
	    [[ "$$status" == PASS ]] || { failed=1; status=$${status:-NO_STATUS}; }; \
	    echo "  $$status $${proof}_$$task"; \
	    grep -E '\] summary: +(failed|unreached|unknown)|\] summary: .*(returned|proved|reached)' \
	      $(FORMAL_BUILD)/$${proof}_$$task/logfile.txt 2>/dev/null | sed 's/^.*summary: */    /' || true; \
	  done; \
	done; \
	exit $$failed

# One proof, stopped at FORMAL_TIMEOUT seconds with its unfinished tasks
# counted as failed
formal-one:
	@rm -rf $(FORMAL_BUILD)/$(PROOF).time $(addprefix $(FORMAL_BUILD)/$(PROOF)_,$(shell \
	  sed -n '/^\[tasks\]/,/^\[/p' $(FORMAL_DIR)/$(PROOF).sby | grep -v '^\[' | grep -v '^ *$$'))
	@start=$$(date +%s); rc=0; \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) bash -c '\
	  $(YOSYS) -q -l $(FORMAL_BUILD)/$(PROOF).read.log -s $(FORMAL_DIR)/$(PROOF).ys >/dev/null 2>&1 || \
	    { echo "FAIL $(PROOF): reading the design failed, see $(FORMAL_BUILD)/$(PROOF).read.log"; exit 1; }; \
	  cd $(FORMAL_DIR) && $(SBY) --sequential -f --prefix ../$(FORMAL_BUILD)/$(PROOF) $(PROOF).sby' \
	  >$(FORMAL_BUILD)/$(PROOF).log 2>&1 || rc=$$?; \
	if [[ $$rc -eq 124 ]]; then echo "TIMEOUT $(PROOF): stopped after $(FORMAL_TIMEOUT) s" >>$(FORMAL_BUILD)/$(PROOF).log; fi; \
	echo $$(( $$(date +%s) - start )) >$(FORMAL_BUILD)/$(PROOF).time
