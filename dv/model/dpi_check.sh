#!/usr/bin/env bash
# =============================================================================
# dpi_check.sh : DPI binding test in the simulator or in Verilator
# =============================================================================
# Usage: dv/model/dpi_check.sh sim|verilator
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

case $1 in
  sim)
    # the simulator leaves work files in the current folder, so it runs in
    # the build folder with the file list made absolute
    work=$root/build/model/dpi_sim
    log=$work/sim.log
    mkdir -p "$work"
    sed -e "s|^+incdir+|+incdir+$root/|" -e "/^+incdir/! s|^|$root/|" dv/model/ak_model.f >"$work/files.f"
    echo "$root/dv/model/ak_model_dpi_tb.sv" >>"$work/files.f"
    (cd "$work" && "$root/tools/sim" -f files.f --top ak_model_dpi_tb >"$log" 2>&1)
    ;;
  verilator)
    log=build/model/dpi_verilator.log
    rm -rf build/model/verilator
    mkdir -p build/model/verilator
    verilator --binary -Wall --top-module ak_model_dpi_tb -f dv/model/ak_model.f dv/model/ak_model_dpi_tb.sv \
      -CFLAGS "-std=c++17 -O0" --Mdir build/model/verilator -o ak_model_dpi_tb \
      >build/model/dpi_verilator_build.log 2>&1
    build/model/verilator/ak_model_dpi_tb >"$log" 2>&1
    ;;
  *)
    echo "usage: $0 sim|verilator" >&2
    exit 2
    ;;
esac
grep -q "ak_model_dpi_tb: PASS" "$log" || { cat "$log" >&2; exit 1; }
echo "dpi_check: $1 PASS"
