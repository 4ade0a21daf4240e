#!/usr/bin/env bash
# =============================================================================
# rtl_check.sh : unit RTL against the model in a small testbench
# =============================================================================
# Usage: dv/model/rtl_check.sh mem|cap SEED_NAME [PLUSARGS...]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
declare -A seeds=([amber]=11 [birch]=23 [cedar]=37)
bench=$1
name=$2
shift 2
[[ -n ${seeds[$name]:-} ]] || { echo "rtl_check: unknown seed $name" >&2; exit 2; }
case $bench in
  mem) lists=(rtl/mem/ak_mem.f) ;;
  cap) lists=(rtl/dfe/ak_dfe.f rtl/mem/ak_mem.f) ;;
  *) echo "rtl_check: unknown bench $bench" >&2; exit 2 ;;
esac
top=ak_model_${bench}_tb

# The simulator leaves work files in the current folder, so it runs in the
# build folder with file lists made absolute, each file once.
work=$root/build/model/${bench}_$name
mkdir -p "$work"
{
  for list in "${lists[@]}"; do sed "s|^|$root/|" "$root/$list"; done | awk '!seen[$0]++'
  sed -e "s|^+incdir+|+incdir+$root/|" -e "/^+incdir/! s|^|$root/|" "$root/dv/model/ak_model.f"
  echo "$root/dv/model/$top.sv"
} >"$work/files.f"

cd "$work"
status=0
"$root/tools/sim" -f files.f --top "$top" --seed "${seeds[$name]}" "$@" >sim.log 2>&1 || status=$?
grep -E "^$top:|rror" sim.log | head -20
[[ $status -eq 0 ]] && grep -q "^$top: PASS" sim.log
