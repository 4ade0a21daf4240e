#!/usr/bin/env bash
# =============================================================================
# pnr.sh : layout of the synthesized netlist with laypnr
# =============================================================================
# Usage: tools/pnr.sh [CONFIG]
set -euo pipefail

config=${1:-syn/config.mk}
netlist=build/infra/synth/ak_top.v
out=build/infra/pnr
flow=${FLOW_HOME:-/opt/orfs/flow}

command -v laypnr >/dev/null || { echo "pnr: laypnr not found" >&2; exit 2; }
[[ -f $flow/Makefile ]] || { echo "pnr: flow not found at $flow" >&2; exit 2; }
[[ -f $config ]] || { echo "pnr: $config not found" >&2; exit 2; }
[[ -f $netlist ]] || tools/synth.sh
mkdir -p "$out"

# The stock flow runs with laypnr in place of openroad and the synthesized
# netlist in place of its own synthesis.
make -f "$flow/Makefile" \
  DESIGN_CONFIG="$PWD/$config" \
  DESIGN_HOME="$PWD" \
  WORK_HOME="$PWD/$out" \
  OPENROAD_EXE="$(command -v laypnr)" \
  SYNTH_NETLIST_FILES="$PWD/$netlist" \
  NUM_CORES="$(nproc)"
