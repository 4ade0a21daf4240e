#!/usr/bin/env bash
# =============================================================================
# run.sh : top-level reset test from a fixed or random start state
# =============================================================================
# Usage: dv/unit/reset_vl/run.sh ones|zeros|random|sim|build [SEED_NAME]
# ones, zeros and random run the Verilator build, sim runs the simulator with
# ak_top in a random two-state start, build only makes the Verilator build.
set -euo pipefail

start=$1
seed_name=${2:-amber}
case $seed_name in
  amber) seed=11 ;;
  birch) seed=23 ;;
  cedar) seed=37 ;;
  *) echo "run.sh: unknown seed name $seed_name" >&2; exit 2 ;;
esac

root=$(pwd)
tb=dv/unit/reset_vl/tb_reset_vl.sv
out=build/reset_vl
bin=$out/obj/Vtb
mkdir -p "$out"

# Simulator run in a folder of its own, so runs may start together
if [[ $start == sim ]]; then
  run=$out/sim_$seed_name
  rm -rf "$run"
  mkdir -p "$run"
  sed -e '/^\s*$/d' -e "s#^#$root/#" rtl/ak_top.f >"$run/top.f"
  cd "$run"
  exec "$root/tools/sim" --random-init "$seed" ak_top -f top.f "$root/$tb" --top tb_reset_vl \
    --seed "$seed" +start="random_$seed_name"
fi

case $start in
  build) rand_reset= ;;
  ones) rand_reset=1 ;;
  zeros) rand_reset=0 ;;
  random) rand_reset=2 ;;
  *) echo "run.sh: unknown start $start" >&2; exit 2 ;;
esac

# One Verilator build shared by the runs, made under a lock. It is remade when
# the testbench or any design file is newer than the binary.
(
  flock 9
  stale=0
  [[ -x $bin ]] || stale=1
  if [[ $stale == 0 ]]; then
    for file in $tb $(grep -v '^\s*$' rtl/ak_top.f); do
      [[ $file -nt $bin ]] && { stale=1; break; }
    done
  fi
  if [[ $stale == 1 ]]; then
    rm -rf "$out/obj"
    if ! verilator --binary --timing --assert --x-initial unique --x-assign unique \
        -Wno-fatal -Wno-lint -Wno-style -j 4 -Mdir "$out/obj" -o Vtb --top-module tb_reset_vl \
        -f rtl/ak_top.f "$tb" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
        >"$out/build.log" 2>&1; then
      tail -n 30 "$out/build.log"
      echo "run.sh: Verilator build failed" >&2
      exit 1
    fi
  fi
) 9>"$out/.lock"

[[ $start == build ]] && exit 0
exec "$bin" +verilator+rand+reset+$rand_reset +verilator+seed+$seed +start="${start}_$seed_name"
