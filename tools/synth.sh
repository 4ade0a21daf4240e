#!/usr/bin/env bash
# =============================================================================
# synth.sh : full-design synthesis at the ASAP7 slow corner
# =============================================================================
# Usage: tools/synth.sh [FILELIST [TOP [MARGIN_PS]]]
set -euo pipefail

filelist=${1:-rtl/ak_top.f}
top=${2:-ak_top}
margin=${3:-0}
sdc=syn/ak_top.sdc
out=build/infra/synth
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
libdir=$platform/lib/NLDM

command -v gatesyn >/dev/null || { echo "synth: gatesyn not found" >&2; exit 2; }
for file in "$filelist" "$sdc" syn/ram/ak_ram_sp.sv; do
  [[ -f $file ]] || { echo "synth: $file not found" >&2; exit 2; }
done
[[ -d $libdir ]] || { echo "synth: ASAP7 platform not found at $platform" >&2; exit 2; }

# A margin makes the build aim at the period less the margin, so that the
# slack printed at the real clock shows where the margin is not reached.
figures=()
if ((margin > 0)); then
  out=build/infra/synth_margin
  period=$(awk '$1 == "set" && $2 == "clk_period" { print $3 }' "$sdc")
  [[ -n $period ]] || { echo "synth: no clk_period in $sdc" >&2; exit 2; }
  figures=(--figures "aim $(awk -v p="$period" -v m="$margin" 'BEGIN { printf "%.4f", (p - m) / p }')")
fi
mkdir -p "$out"

# Four threads at most on the shared build machine
threads=${SYNTH_THREADS:-4}
((threads >= 1 && threads <= 4)) || { echo "synth: SYNTH_THREADS must be 1 to 4" >&2; exit 2; }

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# The behavioural RAM wrapper is swapped for the one that places macros.
grep -q 'rtl/common/ak_ram_sp.sv' "$filelist" ||
  { echo "synth: $filelist does not list rtl/common/ak_ram_sp.sv" >&2; exit 2; }
sed 's|rtl/common/ak_ram_sp.sv|syn/ram/ak_ram_sp.sv|' "$filelist" >"$out/$top.f"

# -----------------------------------------------------------------------------
# Libraries, slow corner, RVT
# -----------------------------------------------------------------------------

# Standard cells first because the first library sets the time unit.
libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
             SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120; do
  lib=$(ls "$libdir"/asap7sc7p5t_"$group".lib* 2>/dev/null | head -n 1)
  [[ -n $lib ]] || { echo "synth: library $group not found" >&2; exit 2; }
  libs+=(--lib "$lib")
done
for macro in fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64; do
  [[ -f $libdir/$macro.lib ]] || { echo "synth: $macro.lib not found" >&2; exit 2; }
  libs+=(--lib "$libdir/$macro.lib")
done

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

set +e
gatesyn --top "$top" "${libs[@]}" \
  --sdc "$sdc" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity \
  "${figures[@]}" \
  --threads "$threads" \
  --stages "$out/stages" \
  --stat "$out/$top.stat" \
  -o "$out/$top.v" \
  -f "$out/$top.f" >"$out/$top.log" 2>&1
status=$?
set -e

grep -E 'ERROR|Error|FLOW-|SDC-|slack|WNS|period' "$out/$top.log" | head -n 40 || true
if ((status != 0)); then
  echo "synth: FAIL $top (status $status, log $out/$top.log)"
  exit 1
fi
echo "synth: PASS $top, netlist $out/$top.v, cells in $out/$top.stat"
