#!/usr/bin/env bash
# =============================================================================
# run_vit_state.sh : build one altered state area case and simulate it
# =============================================================================
set -euo pipefail

case_name=$1
seed=$2
out=build/review/vit_${case_name}_${seed}

mkdir -p "$out"
python3 dv/tests/cases/review/vit_state_case.py "$case_name" "$out" --seed "$seed"
tools/sim -f dv/unit/vit/tb_vit.f --top tb --seed "$seed" +case="$out" 2>&1 | tee "$out/sim.log" || true
grep -q "^PASS:" "$out/sim.log"

# No assertion of the unit may fail, whatever the case checks
if grep -q "assertion failed" "$out/sim.log"; then
  echo "FAIL: $(grep -c 'assertion failed' "$out/sim.log") assertion failures in the unit"
  grep -m 3 "assertion failed" "$out/sim.log"
  exit 1
fi

# The last job of short_window may be refused or decide nothing
if [[ $case_name == short_window ]]; then
  line=$(grep "job 2 complete:" "$out/sim.log")
  read -r status r0 r1 < <(sed -E 's/.*status ([0-9]+) result ([0-9a-f]+) ([0-9a-f]+).*/\1 \2 \3/' <<<"$line")
  advance=$(( (16#$r1 >> 6) & 0x3FF ))
  if [[ $status != 4 && ! ($status == 0 && $((16#$r0)) == 0 && $advance == 0) ]]; then
    echo "FAIL: continue job on a header with U = 0 ended with status $status, Nout $((16#$r0)), A $advance"
    exit 1
  fi
  echo "short_window: last job status $status, Nout $((16#$r0)), A $advance"
fi
