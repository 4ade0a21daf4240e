#!/usr/bin/env bash
# =============================================================================
# run_unit_review.sh : run a review testbench against one unit's file list
# =============================================================================
# Usage: dv/tests/cases/review/run_unit_review.sh NAME FILELIST TESTBENCH [PLUSARGS...]
set -euo pipefail

name=$1
filelist=$2
bench=$3
shift 3

root=$(pwd)
here=dv/tests/cases/review
out=build/review/$name
rm -rf "$out"
mkdir -p "$out"

sed -e '/^\s*$/d' -e "s#^#$root/#" "$filelist" >"$out/unit.f"
status=0
(cd "$out" && "$root/tools/sim" -f unit.f "$root/$here/$bench.sv" --top "$bench" --seed 1 "$@") \
  >"$out/sim.log" 2>&1 || status=$?
cat "$out/sim.log"
if [[ $status -ne 0 ]]; then
  echo "FAIL $name: simulator exit $status"
  exit 1
fi
grep -q "^PASS" "$out/sim.log" || { echo "FAIL $name: no pass line"; exit 1; }
