#!/usr/bin/env bash
# =============================================================================
# pnr.sh : unit synthesis, layout and equivalence with gatesyn, laypnr, eqcheck
# =============================================================================
# Usage: tools/pnr.sh [CONFIG [UNIT..]]
set -euo pipefail

config=${1:-syn/config.mk}
shift || true
units=("$@")
if ((${#units[@]} == 0)); then
  read -r -a units <<<"${PNR_UNITS:-cfg sched calu dma dfe vit bit cmac ctl mem}"
fi

root=$PWD
flow=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow/platforms/asap7
libdir=$platform/lib/NLDM
sdc=syn/ak_top.sdc
cores=${PNR_CORES:-4}
eq_wall=${PNR_EQ_WALL_S:-1800}
out_root=build/pnr

for tool in gatesyn laypnr eqcheck; do
  command -v "$tool" >/dev/null || { echo "pnr: $tool not found" >&2; exit 2; }
done
[[ -f $flow/Makefile ]] || { echo "pnr: flow not found at $flow" >&2; exit 2; }
for file in "$config" "$sdc" syn/report.tcl syn/ram/ak_ram_sp.sv tools/route_hold.tcl; do
  [[ -f $file ]] || { echo "pnr: $file not found" >&2; exit 2; }
done
((cores <= 4)) || { echo "pnr: PNR_CORES over 4 is not allowed on the shared machine" >&2; exit 2; }

# -----------------------------------------------------------------------------
# Libraries, slow corner for synthesis and the equivalence check
# -----------------------------------------------------------------------------

slow_libs=()
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
             SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120; do
  lib=$(ls "$libdir"/asap7sc7p5t_"$group".lib* 2>/dev/null | head -n 1)
  [[ -n $lib ]] || { echo "pnr: library $group not found" >&2; exit 2; }
  slow_libs+=("$lib")
done
for macro in fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64; do
  [[ -f $libdir/$macro.lib ]] || { echo "pnr: $macro.lib not found" >&2; exit 2; }
  slow_libs+=("$libdir/$macro.lib")
done

# A part of a unit, as mem_bank for ak_mem_bank, takes its unit's file list
unit_filelist() {
  local unit=${1%%_*} list
  for list in rtl/$unit/ak_$unit.f rtl/$unit/$unit.f; do
    [[ -f $list ]] && { echo "$list"; return 0; }
  done
  return 1
}

# One variable of the layout config as make sees it for a unit
config_value() {
  make --no-print-directory -s -f "$config" -f - UNIT="$1" "ak-print-$2" <<'EOF'
ak-print-%: ; @echo '$($*)'
EOF
}

# Any line that is not "name value" in the summary is a missing figure
field() {
  awk -v key="$2" '$1 == key { print $2; found = 1 } END { if (!found) print "missing" }' "$1"
}

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------

run_unit() {
  local unit=$1
  local top=ak_$unit
  local dir=$out_root/$unit
  local syn=$dir/synth
  local work=$dir/flow
  local eq=$dir/eq
  local summary=$dir/summary.txt
  local filelist start seconds status

  filelist=$(unit_filelist "$unit") || { echo "pnr: no file list for $unit" >&2; return 2; }
  local results=$work/results/asap7/$top/base
  local logs=$work/logs/asap7/$top/base
  start=$(date +%s)

  # PNR_REUSE=1 takes the unit's earlier layout and redoes only its figures
  # and the equivalence check
  local reuse=0
  if [[ ${PNR_REUSE:-0} == 1 && -f $results/6_final.odb && -f $syn/$top.v ]]; then
    reuse=1
  else
    rm -rf "$dir"
    mkdir -p "$syn" "$work" "$eq/in"
  fi

  # Synthesis with the macro RAM wrapper
  if grep -q 'rtl/common/ak_ram_sp.sv' "$filelist"; then
    sed 's|rtl/common/ak_ram_sp.sv|syn/ram/ak_ram_sp.sv|' "$filelist" >"$syn/$top.f"
  else
    cp "$filelist" "$syn/$top.f"
  fi

  # A reduced size comes from the config's VERILOG_TOP_PARAMS, pairs of name
  # and value, and goes into the file list so that the reference gets it too
  local params words index
  params=$(config_value "$unit" VERILOG_TOP_PARAMS) ||
    { echo "pnr: $config not readable for $unit" >&2; return 2; }
  read -r -a words <<<"$params"
  if ((${#words[@]} % 2 != 0)); then
    echo "pnr: VERILOG_TOP_PARAMS of $unit is not name and value pairs" >&2
    return 2
  fi
  for ((index = 0; index < ${#words[@]}; index += 2)); do
    echo "-G ${words[index]}=${words[index + 1]}" >>"$syn/$top.f"
  done

  local lib_args=()
  for lib in "${slow_libs[@]}"; do lib_args+=(--lib "$lib"); done
  if ((reuse == 0)); then
    set +e
    gatesyn --top "$top" "${lib_args[@]}" \
      --sdc "$sdc" \
      --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
      --dont-use 'SDF*' --dont-use 'ICG*' \
      --same-polarity \
      --threads "$cores" \
      --stages "$eq/in/stages" \
      --stat "$syn/$top.stat" \
      -o "$syn/$top.v" \
      -f "$syn/$top.f" >"$syn/$top.log" 2>&1
    status=$?
    set -e
    if ((status != 0)); then
      echo "pnr: $unit synthesis failed (log $syn/$top.log)"
      echo "synthesis fail" >"$summary"
      return 1
    fi

    # Layout: the stock flow with laypnr in place of openroad, and laypnr's
    # hold repair on the routed wires after detailed routing
    set +e
    make -f "$flow/Makefile" \
      DESIGN_CONFIG="$root/$config" \
      DESIGN_HOME="$root" \
      UNIT="$unit" \
      WORK_HOME="$root/$work" \
      OPENROAD_EXE="$(command -v laypnr)" \
      SYNTH_NETLIST_FILES="$root/$syn/$top.v" \
      POST_DETAIL_ROUTE_TCL="$root/tools/route_hold.tcl" \
      NUM_CORES="$cores" >"$dir/flow.log" 2>&1
    status=$?
    set -e
    if ((status != 0)) || [[ ! -f $results/6_final.odb ]]; then
      echo "pnr: $unit layout failed (log $dir/flow.log)"
      echo "layout fail" >"$summary"
      return 1
    fi
  fi

  # Figures of the routed design, read with the flow's own loader
  set +e
  make -f "$flow/Makefile" \
    DESIGN_CONFIG="$root/$config" \
    DESIGN_HOME="$root" \
    UNIT="$unit" \
    WORK_HOME="$root/$work" \
    OPENROAD_EXE="$(command -v laypnr)" \
    SYNTH_NETLIST_FILES="$root/$syn/$top.v" \
    NUM_CORES="$cores" \
    RUN_SCRIPT="$root/syn/report.tcl" \
    RUN_LOG_NAME_STEM=ak_report \
    AK_REPORT="$root/$dir/layout.txt" \
    run >"$dir/report.log" 2>&1
  status=$?
  set -e
  if ((status != 0)) || [[ ! -s $dir/layout.txt ]]; then
    echo "pnr: $unit layout report failed (log $dir/report.log)"
    echo "report fail" >"$summary"
    return 1
  fi

  # Router violations from the last count of detailed routing; a report file
  # with content also counts, as the count line may be cut off
  local drc
  drc=$(grep -E 'Number of violations' "$logs/5_2_route.log" | tail -n 1 |
    sed -E 's/.*= *([0-9]+).*/\1/')
  [[ $drc =~ ^[0-9]+$ ]] || drc=missing
  local drc_report=$work/reports/asap7/$top/base/5_route_drc.rpt
  if [[ ! -f $drc_report ]]; then
    drc=missing
  elif [[ -s $drc_report && $drc == 0 ]]; then
    drc=report
  fi
  seconds=$(($(date +%s) - start))
  ((reuse == 0)) || seconds=reused

  # Layout time alone from the flow's own table of stages
  local layout_seconds
  layout_seconds=$(awk '$1 == "Total" && $2 ~ /^[0-9]+$/ { total = $2 } END { print total }' "$dir/flow.log")
  [[ -n $layout_seconds ]] || layout_seconds=missing

  # Equivalence of the routed netlist to the RTL
  cp "$results/6_final.v" "$eq/in/routed.v"
  set +e
  gatesyn ref --top "$top" "${lib_args[@]}" \
    -o "$eq/in/ref.v" --findings "$eq/in/ref.findings" \
    -f "$syn/$top.f" >"$eq/ref.log" 2>&1
  status=$?
  set -e
  local eq_result=missing
  local eq_seconds=0
  local dont_care=""
  if ((status != 0)); then
    eq_result="ref-fail"
  else
    dont_care=free
    if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$eq/in/ref.findings"; then
      dont_care=dont_care
    fi
    local liberty
    liberty=$(printf "'%s', " "${slow_libs[@]}")
    cat >"$eq/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${liberty%, }]
mode: replace
golden_x: $dont_care
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: $eq_wall
threads: $cores
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF
    local eq_start
    eq_start=$(date +%s)
    set +e
    (cd "$eq" && eqcheck --config job.yaml >run.log 2>&1)
    status=$?
    set -e
    eq_seconds=$(($(date +%s) - eq_start))
    case $status in
      0) eq_result=equal ;;
      1) eq_result=not-equal ;;
      2) eq_result=undecided ;;
      *) eq_result="refused-$status" ;;
    esac
  fi

  {
    cat "$dir/layout.txt"
    echo "router_drc $drc"
    echo "equivalence $eq_result"
    echo "seconds $seconds"
    echo "layout_seconds $layout_seconds"
    echo "equivalence_seconds $eq_seconds"
    echo "golden_x ${dont_care:-none}"
    echo "parameters ${params:-none}"
  } >"$summary"
  echo "pnr: $unit done in $seconds s"
}

# -----------------------------------------------------------------------------
# All units, then one table
# -----------------------------------------------------------------------------

# PNR_TABLE_ONLY=1 prints the table of earlier runs
mkdir -p "$out_root"
failed=0
if [[ ${PNR_TABLE_ONLY:-0} != 1 ]]; then
  for unit in "${units[@]}"; do
    run_unit "$unit" || failed=1
  done
fi

table=$out_root/summary.txt
{
  printf '%-10s %8s %10s %7s %5s %9s %9s %9s %9s %-10s %7s %7s %s\n' \
    unit cells area_um2 unrouted drc wc_setup wc_hold bc_setup bc_hold equivalence layout_s total_s result
  for unit in "${units[@]}"; do
    file=$out_root/$unit/summary.txt
    if [[ ! -f $file ]]; then
      printf '%-10s %s\n' "$unit" "no summary"
      failed=1
      continue
    fi
    if ! grep -q '^cells ' "$file"; then
      printf '%-10s %s\n' "$unit" "$(cat "$file")"
      failed=1
      continue
    fi
    verdict=pass
    for key in cells area unrouted router_drc wc_setup wc_hold bc_setup bc_hold equivalence \
      wc_latency_min wc_latency_max bc_latency_min bc_latency_max; do
      [[ $(field "$file" $key) != missing ]] || verdict=fail
    done
    [[ $(field "$file" unrouted) == 0 ]] || verdict=fail
    [[ $(field "$file" router_drc) == 0 ]] || verdict=fail
    [[ $(field "$file" equivalence) == equal ]] || verdict=fail
    for key in wc_setup wc_hold bc_setup bc_hold; do
      awk -v s="$(field "$file" $key)" 'BEGIN { exit !(s ~ /^-?[0-9.]+$/ && s >= 0) }' ||
        verdict=fail
    done
    [[ $verdict == pass ]] || failed=1
    printf '%-10s %8s %10s %7s %5s %9s %9s %9s %9s %-10s %7s %7s %s\n' "$unit" \
      "$(field "$file" cells)" "$(field "$file" area)" "$(field "$file" unrouted)" \
      "$(field "$file" router_drc)" "$(field "$file" wc_setup)" "$(field "$file" wc_hold)" \
      "$(field "$file" bc_setup)" "$(field "$file" bc_hold)" "$(field "$file" equivalence)" \
      "$(field "$file" layout_seconds)" "$(field "$file" seconds)" "$verdict"
  done
} | tee "$table"
exit $failed
