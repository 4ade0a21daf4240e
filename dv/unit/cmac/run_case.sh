#!/usr/bin/env bash
# =============================================================================
# run_case.sh : build one ak_cmac case and simulate it
# =============================================================================
# Arguments: CASE SEED [simulator wrapper options, e.g. --random-init N ak_cmac]
set -euo pipefail

case_name=$1
seed=$2
shift 2
out=build/cmac/${case_name}_${seed}${1:+_init}

mkdir -p "$out"
python3 dv/unit/cmac/gen_case.py "dv/tests/cases/cmac/${case_name}.json" "$out" --seed "$seed"
tools/sim "$@" -f dv/unit/cmac/tb_cmac.f --top tb --seed "$seed" +case="$out" 2>&1 | tee "$out/sim.log"
grep -q "^PASS:" "$out/sim.log"
