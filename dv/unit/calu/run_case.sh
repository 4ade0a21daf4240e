#!/usr/bin/env bash
# =============================================================================
# run_case.sh : build one ak_calu case and simulate it
# =============================================================================
# Arguments: CASE SEED [simulator wrapper options, e.g. --random-init N ak_calu]
set -euo pipefail

case_name=$1
seed=$2
shift 2
out=build/calu/${case_name}_${seed}${1:+_init}

mkdir -p "$out"
python3 dv/unit/calu/gen_case.py "dv/tests/cases/calu/${case_name}.json" "$out" --seed "$seed"
tools/sim "$@" -f dv/unit/calu/tb_calu.f --top tb --seed "$seed" +case="$out" 2>&1 | tee "$out/sim.log"
grep -q "^PASS:" "$out/sim.log"
