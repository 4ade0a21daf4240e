#!/usr/bin/env bash
# =============================================================================
# run_top_review.sh : build a review program and run its top-level testbench
# =============================================================================
# Usage: dv/tests/cases/review/run_top_review.sh NAME PROGRAM TESTBENCH TEST
set -euo pipefail

name=$1
program=$2
bench=$3
test=$4

root=$(pwd)
here=dv/tests/cases/review
out=build/review/$name
rm -rf "$out"
mkdir -p "$out"

riscv64-unknown-elf-gcc -march=rv32imc -mabi=ilp32 -nostdlib -nostartfiles -Ttext=0 \
  -I dv/tests/cases/top -o "$out/prog.elf" "$here/$program.S"
riscv64-unknown-elf-objcopy -O binary "$out/prog.elf" "$out/prog.bin"
od -An -v -tx4 -w4 "$out/prog.bin" | tr -d ' ' >"$out/prog.hex"
riscv64-unknown-elf-objdump -d "$out/prog.elf" >"$out/prog.dis"

sed -e '/^\s*$/d' -e "s#^#$root/#" rtl/ak_top.f >"$out/top.f"
(cd "$out" && "$root/tools/sim" -f top.f "$root/$here/$bench.sv" --top "$bench" --seed 1 \
  +prog=prog.hex +test="$test") | tee "$out/sim.log"
grep -q "^PASS" "$out/sim.log" || { echo "FAIL $name: no pass line"; exit 1; }
