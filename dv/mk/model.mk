# =============================================================================
# model.mk : reset testbench build ahead of the test runs
# =============================================================================

.PHONY: reset-vl-build

reset-vl-build:
	@dv/unit/reset_vl/run.sh build

# The Verilator build of dv/unit/reset_vl takes over a minute and more on a
# loaded machine, which the runner's per-test limit would count against the
# first reset run. The runner therefore makes it as a job of its own, outside
# that limit, ahead of the reset runs. A failed build is left to the runs,
# which retry it and report it.
TEST_PREBUILDS += --prebuild reset_vl_build 'reset_vl_*' 'dv/unit/reset_vl/run.sh build'
