#!/usr/bin/env bash
# =============================================================================
# run_case.sh : build one ak_bit case and simulate it
# =============================================================================
# Arguments: SCENARIO SEED [simulator wrapper options, e.g. --random-init N ak_bit]
set -euo pipefail

scenario=$1
seed=$2
shift 2
out=build/bit/${scenario}_${seed}${1:+_init}
seed_number=$(python3 -c "import sys; sys.path.insert(0, 'dv/unit/bit'); import gen_case; print(gen_case.SEEDS[sys.argv[1]])" "$seed")

rm -rf "$out"
mkdir -p "$out"
python3 dv/unit/bit/gen_case.py "$scenario" "$seed" "$out"
tools/sim "$@" -f dv/unit/bit/tb_bit.f --top tb_bit --seed "$seed_number" +case="$out" 2>&1 | tee "$out/sim.log"
grep -q "^PASS:" "$out/sim.log"
