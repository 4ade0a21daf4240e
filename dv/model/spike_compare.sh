#!/usr/bin/env bash
# =============================================================================
# spike_compare.sh : model commit log against Spike for one program
# =============================================================================
# Usage: dv/model/spike_compare.sh NAME   (program dv/tests/cases/model/NAME)
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$root/build/model
name=$1

command -v spike >/dev/null || { echo "spike_compare: spike not found" >&2; exit 2; }
command -v dtc >/dev/null || { echo "spike_compare: dtc not found (spike needs it)" >&2; exit 2; }
"$root/dv/model/build.sh" "$build/ak_model_main" "$build/$name.elf" >/dev/null

elf=$build/$name.elf
tohost=$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "tohost" { print $1 }')
[[ -n $tohost ]] || { echo "spike_compare: $name has no tohost" >&2; exit 2; }
tohost=$(printf '0x%08x' "0x$tohost")

# Spike boots from its ROM at 0x1000, so its log is cut to the program (from
# 0x2000) and ends at the store to tohost, after which it keeps polling.
spike_log=$build/$name.spike.log
model_log=$build/$name.model.log
timeout 60 spike --isa=rv32imc --log-commits -m0x2000:0x2000,0x10000:0x2000 --pc=0x2000 "$elf" \
  2>&1 >/dev/null | awk -v stop="mem $tohost " '
    /^core/ && $4 >= "0x00002000" { print; if (index($0, stop)) exit }
  ' >"$spike_log" || true
"$build/ak_model_main" "$elf" >"$model_log"

lines=$(wc -l <"$spike_log")
grep -q "mem $tohost " "$spike_log" || { echo "spike_compare: $name: Spike log has no tohost store" >&2; exit 1; }
if ! diff -u "$spike_log" "$model_log" >"$build/$name.diff"; then
  echo "spike_compare: $name: commit logs differ" >&2
  head -20 "$build/$name.diff" >&2
  exit 1
fi
echo "spike_compare: $name: $lines commits match"
