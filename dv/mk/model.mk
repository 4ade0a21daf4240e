# =============================================================================
# model.mk : reset testbench build ahead of the test runs
# =============================================================================

.PHONY: reset-vl-build

# The Verilator build of dv/unit/reset_vl takes over a minute and more on a
# loaded machine, which the runner's per-test limit would count against the
# first reset run. It is therefore made before the runner starts whenever the
# selected tests include the reset runs. A failed build is left to the runs,
# which retry it and report it.
reset-vl-build:
	-@dv/unit/reset_vl/run.sh build

ifneq ($(filter reset_%,$(or $(TESTS),reset_all)),)
test: reset-vl-build
endif
