#!/usr/bin/env bash
# =============================================================================
# run_case.sh : build one ak_vit case and simulate it
# =============================================================================
# Arguments: CASE SEED [simulator wrapper options, e.g. --random-init N ak_vit]
set -euo pipefail

case_name=$1
seed=$2
shift 2
out=build/vit/${case_name}_${seed}${1:+_init}

mkdir -p "$out"
python3 dv/unit/vit/gen_case.py "$case_name" "$out" --seed "$seed"
tools/sim "$@" -f dv/unit/vit/tb_vit.f --top tb --seed "$seed" +case="$out" 2>&1 | tee "$out/sim.log"
grep -q "^PASS:" "$out/sim.log"
