#!/usr/bin/env bash
# =============================================================================
# run_top.sh : build a program and run one top-level white-box test
# =============================================================================
# Usage: [RANDOM_INIT=MODULE] dv/unit/top/run_top.sh NAME TEST PROGRAM SEED [PLUSARGS...]
# The FFT tests (TEST fft_*) also generate their cases and check the result
# banks against the NumPy model. RANDOM_INIT starts MODULE from a random state.
set -euo pipefail

name=$1
test=$2
program=$3
seed=$4
shift 4

root=$(pwd)
out=build/top/$name
rm -rf "$out"
mkdir -p "$out"

# Program image, one little-endian word per line
riscv64-unknown-elf-gcc -march=rv32imc -mabi=ilp32 -nostdlib -nostartfiles -Ttext=0 \
  -o "$out/prog.elf" "dv/tests/cases/top/$program.S"
riscv64-unknown-elf-objcopy -O binary "$out/prog.elf" "$out/prog.bin"
od -An -v -tx4 -w4 "$out/prog.bin" | tr -d ' ' >"$out/prog.hex"
riscv64-unknown-elf-objdump -d "$out/prog.elf" >"$out/prog.dis"

# File list with absolute paths, so the simulator runs inside the build folder
sed -e '/^\s*$/d' -e "s#^#$root/#" rtl/ak_top.f >"$out/top.f"

plusargs=(+test="${test%%_*}" +prog=prog.hex +results=results.txt)
if [[ $test == fft* ]]; then
  python3 dv/unit/top/fft_check.py gen "$test" "$seed" "$out/cases.txt"
  plusargs+=(+cases=cases.txt)
elif [[ $test == bit* ]]; then
  python3 dv/unit/bit/top_case.py gen "$test" "$seed" "$out"
  plusargs+=(+cases=cases.txt)
elif [[ $test == jobs* || $test == pairs* ]]; then
  python3 dv/unit/top/jobs_check.py gen "$test" "$seed" "$out/cases.txt"
  plusargs+=(+cases=cases.txt)
  dv/model/build.sh >/dev/null
fi

seed_number=$(python3 -c "import zlib,sys; print(zlib.crc32(sys.argv[1].encode()) % 100000)" "$seed")
init=()
[[ -n ${RANDOM_INIT:-} ]] && init=(--random-init "$seed_number" "$RANDOM_INIT")
(cd "$out" && "$root/tools/sim" "${init[@]}" -f top.f +incdir+"$root/dv/unit/dma" +incdir+"$root/dv/unit/top" \
  "$root/dv/unit/dma/tb_axi_sub.sv" "$root/dv/unit/top/tb_top.sv" --top tb_top \
  --seed "$seed_number" "${plusargs[@]}" "$@") | tee "$out/sim.log"
grep -q "^PASS" "$out/sim.log" || { echo "FAIL $name: no pass line"; exit 1; }

if [[ $test == fft* ]]; then
  python3 dv/unit/top/fft_check.py check "$out/cases.txt" "$out/results.txt"
elif [[ $test == bit* ]]; then
  python3 dv/unit/bit/top_case.py check "$test" "$seed" "$out"
elif [[ $test == jobs* || $test == pairs* ]]; then
  python3 dv/unit/top/jobs_check.py check "$out/cases.txt" "$out/results.txt"
elif [[ $test == adjacent ]]; then
  python3 dv/unit/top/fft_check.py pairs "$out/results.txt"
fi
