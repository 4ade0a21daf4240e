# =============================================================================
# formal.mk : ownership and scheduler proofs
# =============================================================================

FORMAL_DIR    := formal
FORMAL_BUILD  := build/formal
FORMAL_PROOFS ?= $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
YOSYS         ?= yosys

.PHONY: formal

# Each proof reads its RTL once (formal/<proof>.ys) and then runs the tasks of
# formal/<proof>.sby on that netlist. Every task must end in PASS: a failed or
# undecided property, a tool error or a missing tool fails the target. abc
# hangs with a long TMPDIR, so everything runs with TMPDIR=/tmp.
formal:
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) not found" >&2; exit 1; }
	@command -v $(YOSYS) >/dev/null || { echo "formal: $(YOSYS) not found" >&2; exit 1; }
	@[[ -n "$(FORMAL_PROOFS)" ]] || { echo "formal: no proofs in $(FORMAL_DIR)" >&2; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  start=$$(date +%s); \
	  rm -rf $(FORMAL_BUILD)/$${proof}_*; \
	  if ! TMPDIR=/tmp $(YOSYS) -q -l $(FORMAL_BUILD)/$$proof.read.log -s $(FORMAL_DIR)/$$proof.ys >/dev/null 2>&1; then \
	    echo "FAIL $$proof: reading the design failed, see $(FORMAL_BUILD)/$$proof.read.log"; failed=1; continue; \
	  fi; \
	  (cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f --prefix ../$(FORMAL_BUILD)/$$proof $$proof.sby) \
	    >$(FORMAL_BUILD)/$$proof.log 2>&1 || failed=1; \
	  echo "$$proof: $$(( $$(date +%s) - start )) s"; \
	  tasks=$$(sed -n '/^\[tasks\]/,/^\[/p' $(FORMAL_DIR)/$$proof.sby | grep -v '^\[' | grep -v '^ *$$'); \
	  for task in $$tasks; do \
	    status=$$(cat $(FORMAL_BUILD)/$${proof}_$$task/status 2>/dev/null | cut -d' ' -f1); \
	    [[ "$$status" == PASS ]] || { failed=1; status=$${status:-NO_STATUS}; }; \
	    echo "  $$status $${proof}_$$task"; \
	    grep -E '\] summary: +(failed|unreached|unknown)|\] summary: .*(returned|proved|reached)' \
	      $(FORMAL_BUILD)/$${proof}_$$task/logfile.txt 2>/dev/null | sed 's/^.*summary: */    /' || true; \
	    grep -h 'Properties: ' $(FORMAL_BUILD)/$${proof}_$$task/engine_0/logfile.txt 2>/dev/null \
	      | tail -1 | sed 's/^ */    /' || true; \
	  done; \
	done; \
	exit $$failed
