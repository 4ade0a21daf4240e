#!/usr/bin/env bash
# =============================================================================
# wl_tb_run.sh : one workload case on the design through the testbench
# =============================================================================
# Usage: wl_tb_run.sh PROGRAM.elf STIM_FOLDER
# Prints the run lines of workload.log, as wl_model_run does, with a FAIL
# line for every testbench error.
set -uo pipefail

program=${1%.elf}
folder=$(cd "$2" && pwd)
name=$(basename "$folder")${WL_DEADLINE_SCALE:+_relaxed}
[[ $name == wl_* ]] || name=wl_$name
run=build/tb/run/$name

# Watchdog: the longer stream, program load and the drain limit
ofdm=$(( $( (cat "$folder/port0.txt" 2>/dev/null || true) | wc -l) * 9 ))
narrow=$(( $( (cat "$folder/port4.txt" 2>/dev/null || true) | wc -l) * 180 ))
stream=$(( ofdm > narrow ? ofdm : narrow ))
limit=$(( stream + ${WL_DRAIN:-60000} + 400000 ))
# Units in the design's file list (bit 5 the DMA), so the model refuses a job
# on a unit the design lacks as the design does
units=31
grep -q 'ak_dma' rtl/ak_top.f 2>/dev/null && units=63
seed=$(( $(printf '%s' "$name" | cksum | cut -d' ' -f1) % 100000 + 1 ))

make -s tb-run TB_TEST=workload TB_NAME="$name" TB_SEED_NAME="$(basename "$folder")" TB_SEED=$seed \
  TB_ARGS="+wl_program=$program +wl_stim=$folder +wl_drain=${WL_DRAIN:-60000} +max_cycles=$limit +units_built=$units +wl_deadline_scale=${WL_DEADLINE_SCALE:-1} ${WL_TB_ARGS:-}" \
  > /dev/null 2>&1
status=$?

[[ -f $run/workload.log ]] && cat "$run/workload.log"
if [[ $status -ne 0 ]]; then
  errors=$(grep -E "ERROR|FATAL|watchdog|Error" "$run/sim.log" 2>/dev/null | head -n 8)
  if [[ -z $errors ]]; then
    echo "FAIL testbench run exited with $status, log in $run/sim.log"
  else
    while IFS= read -r line; do echo "FAIL testbench: $line"; done <<< "$errors"
  fi
  exit 1
fi
grep -q "^TB RESULT .* PASS" "$run/sim.log" || { echo "FAIL testbench did not pass, log in $run/sim.log"; exit 1; }
