#!/usr/bin/env bash
# =============================================================================
# timing.sh : late paths of the synthesized netlist, slow corner
# =============================================================================
# Usage: tools/timing.sh [TOP [MARGIN_PS [NETLIST [OUT]]]]
set -euo pipefail

top=${1:-ak_top}
margin=${2:-278}
sdc=syn/ak_top.sdc
netlist=${3:-build/infra/synth/$top.v}
out=${4:-build/timing}
libdir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM

command -v gatesyn >/dev/null || { echo "timing: gatesyn not found" >&2; exit 2; }
for file in "$netlist" "$sdc" tools/timing.tcl; do
  [[ -f $file ]] || { echo "timing: $file not found (run make synth first)" >&2; exit 2; }
done
mkdir -p "$out"

# Same libraries and order as synth.sh
libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
             SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120; do
  lib=$(ls "$libdir"/asap7sc7p5t_"$group".lib* 2>/dev/null | head -n 1)
  [[ -n $lib ]] || { echo "timing: library $group not found" >&2; exit 2; }
  libs+=("$lib")
done
for macro in fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64; do
  [[ -f $libdir/$macro.lib ]] || { echo "timing: $macro.lib not found" >&2; exit 2; }
  libs+=("$libdir/$macro.lib")
done

rm -f "$out/$top.ends" "$out/$top.paths" "$out/$top.results"
if ! gatesyn tools/timing.tcl "$top" "$netlist" "$sdc" "$out" "$margin" "${libs[@]}" \
    >"$out/$top.log" 2>&1; then
  grep -E 'ERROR' "$out/$top.log" | head -n 20 || true
  echo "timing: FAIL $top (log $out/$top.log)"
  exit 1
fi
# A clean report holds only the tool's no-path line, which the grouping
# script would count as unparsed
if [[ $(grep -cv '^no path is found$' "$out/$top.ends") -eq 0 && -s $out/$top.ends ]]; then
  echo "# no endpoint under the margin" > "$out/$top.ends"
fi
for report in ends paths results; do
  [[ -s $out/$top.$report ]] || { echo "timing: FAIL $top, empty $out/$top.$report"; exit 1; }
done
grep -E '^(cells|worst slack|total negative)' "$out/$top.results"
echo "timing: PASS $top, endpoints under $margin ps in $out/$top.ends"
