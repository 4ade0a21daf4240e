#!/usr/bin/env bash
# =============================================================================
# run_top_smoke.sh : build the smoke program and run the top-level check
# =============================================================================
# Usage: dv/unit/dfe/run_top_smoke.sh NAME SEED [PLUSARGS...]
set -euo pipefail

name=$1
seed=$2
shift 2

out=build/dfe/$name
mkdir -p "$out"

# Program image, one little-endian word per line
riscv64-unknown-elf-gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -nostartfiles -Ttext=0 \
  -o "$out/smoke.elf" dv/tests/cases/dfe/top_smoke.S
riscv64-unknown-elf-objcopy -O binary "$out/smoke.elf" "$out/smoke.bin"
od -An -v -tx4 -w4 "$out/smoke.bin" | tr -d ' ' >"$out/smoke.hex"

tools/sim -f rtl/ak_top.f dv/unit/dfe/tb_top_smoke.sv --top tb_top_smoke --seed "$seed" \
  +prog="$out/smoke.hex" "$@"
