# =============================================================================
# formal.mk : ownership and scheduler proofs
# =============================================================================

FORMAL_DIR     := formal
FORMAL_BUILD   := build/formal
FORMAL_ALL     := $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
FORMAL_PROOFS  ?= $(FORMAL_ALL)
FORMAL_JOBS    ?= 8
FORMAL_TIMEOUT ?= 170
YOSYS          ?= yosys

# Proof sizes: two contexts, four groups, four banks
FORMAL_SIZES   := NUM_CTX=2 CTX_W=1 NUM_GROUP=4 GROUP_W=2 NUM_BANK=4 BANK_W=2

formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/p' $(FORMAL_DIR)/$(1).sby | grep -v '^\[' | grep -v '^ *$$')
FORMAL_RUNS    := $(foreach proof,$(FORMAL_PROOFS),$(addprefix $(proof).,$(call formal_tasks,$(proof))))

.PHONY: formal formal-task formal-summary formal-sources

# Every task of every proof runs as its own process, at most FORMAL_JOBS at a
# time, each stopped after FORMAL_TIMEOUT seconds. Every task must end in
# PASS: a failed or undecided property, a task stopped at the time limit, a
# tool error or a missing tool fails the target. abc hangs with a long
# TMPDIR, so everything runs with TMPDIR=/tmp.
formal: formal-sources
	@[[ -n "$(FORMAL_RUNS)" ]] || { echo "formal: no proofs in $(FORMAL_DIR)" >&2; exit 1; }
	@start=$$(date +%s); \
	printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I{} sh -c \
	  'run={}; $(MAKE) --no-print-directory formal-task PROOF=$${run%%.*} TASK=$${run#*.} >/dev/null 2>&1' || true; \
	echo "formal: $$(( $$(date +%s) - start )) s of wall clock"
	@$(MAKE) --no-print-directory formal-summary

# Status of every task of the last run
formal-summary:
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  dir=$(FORMAL_BUILD)/$$run; \
	  status=$$(cat $$dir/result 2>/dev/null || echo NO_STATUS); \
	  [[ "$$status" == PASS ]] || failed=1; \
	  echo "$$status $$run ($$(cat $$dir/time 2>/dev/null || echo '?') s)"; \
	  grep -E '\] summary: +(failed|unreached|unknown)' $$dir/sby.log 2>/dev/null | \
	    sed 's/^.*summary: */    /' || true; \
	done; \
	exit $$failed

# The proofs read the RTL with the shared package cut to the proof sizes.
# Only the size constants change, and each one must be found. Tasks started
# side by side may build these files at the same time, so each is written
# under a name of its own and renamed.
$(FORMAL_BUILD)/ak_pkg.sv: rtl/common/ak_pkg.sv dv/mk/formal.mk
	@mkdir -p $(@D)
	@tmp=$@.$$$$; cp $< $$tmp; \
	for pair in $(FORMAL_SIZES); do \
	  name=$${pair%%=*}; value=$${pair#*=}; \
	  grep -Eq "localparam int unsigned $$name +=" $$tmp || { echo "formal: $$name not in $<" >&2; rm -f $$tmp; exit 1; }; \
	  sed -Ei "s/(localparam int unsigned $$name +=) *[0-9]+;/\1 $$value;/" $$tmp; \
	done; \
	mv $$tmp $@

$(FORMAL_BUILD)/%.f: rtl/mem/%.f $(FORMAL_BUILD)/ak_pkg.sv
	@sed 's#^rtl/common/ak_pkg.sv$$#$(FORMAL_BUILD)/ak_pkg.sv#' $< >$@.$$$$ && mv $@.$$$$ $@

$(FORMAL_BUILD)/%.f: rtl/sched/%.f $(FORMAL_BUILD)/ak_pkg.sv
	@sed 's#^rtl/common/ak_pkg.sv$$#$(FORMAL_BUILD)/ak_pkg.sv#' $< >$@.$$$$ && mv $@.$$$$ $@

formal-sources: $(FORMAL_BUILD)/ak_pkg.sv $(FORMAL_BUILD)/ak_mem.f $(FORMAL_BUILD)/sched.f

# Design of one proof, read once by formal/<proof>.ys and shared by its tasks
FORMAL_INPUTS := $(wildcard rtl/*/*.sv rtl/*/*.f $(FORMAL_DIR)/*.sv) $(FORMAL_BUILD)/ak_pkg.sv

$(FORMAL_BUILD)/%.il: $(FORMAL_DIR)/%.ys $(FORMAL_INPUTS) | formal-sources
	@tmp=$@.$$$$; \
	TMPDIR=/tmp $(YOSYS) -q -l $(FORMAL_BUILD)/$*.read.log -p "script $<; write_rtlil $$tmp" >/dev/null 2>&1 || \
	  { rm -f $$tmp; echo "formal: reading the design of $* failed, see $(FORMAL_BUILD)/$*.read.log" >&2; exit 1; }; \
	mv $$tmp $@

# One task of one proof, in its own folder. Tasks started side by side build
# the design of their proof under a lock, so only the first one reads it.
# The result file holds PASS only when the proof tool says PASS.
formal-task: formal-sources
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) not found" >&2; exit 1; }
	@command -v $(YOSYS) >/dev/null || { echo "formal: $(YOSYS) not found" >&2; exit 1; }
	@[[ -f $(FORMAL_DIR)/$(PROOF).sby && -f $(FORMAL_DIR)/$(PROOF).ys ]] || \
	  { echo "formal: no proof $(PROOF) in $(FORMAL_DIR)" >&2; exit 1; }
	@dir=$(FORMAL_BUILD)/$(PROOF).$(TASK); rm -rf $$dir; mkdir -p $$dir; \
	echo FAIL >$$dir/result; start=$$(date +%s); rc=0; \
	cp $(FORMAL_DIR)/$(PROOF).sby $$dir/; \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) bash -c '\
	  flock $(FORMAL_BUILD)/$(PROOF).lock $(MAKE) --no-print-directory $(FORMAL_BUILD)/$(PROOF).il && \
	  cp $(FORMAL_BUILD)/$(PROOF).il '$$dir'/design.il && \
	  cd '$$dir' && $(SBY) -f -d run $(PROOF).sby $(TASK)' >$$dir/sby.log 2>&1 || rc=$$?; \
	echo $$(( $$(date +%s) - start )) >$$dir/time; \
	if [[ $$rc -eq 124 ]]; then \
	  echo "TIMEOUT $(PROOF).$(TASK): stopped after $(FORMAL_TIMEOUT) s" | tee -a $$dir/sby.log; echo TIMEOUT >$$dir/result; \
	elif grep -q 'DONE (PASS, rc=0)' $$dir/sby.log && [[ $$rc -eq 0 ]]; then \
	  echo PASS >$$dir/result; \
	fi; \
	echo "$$(cat $$dir/result) $(PROOF).$(TASK): $$(cat $$dir/time) s"; \
	grep -E '\] summary: |DONE|formal:' $$dir/sby.log | sed 's/^.*\] /  /' || true; \
	[[ $$(cat $$dir/result) == PASS ]]
