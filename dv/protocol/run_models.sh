#!/usr/bin/env bash
# =============================================================================
# run_models.sh : check the protocol models and their failing variants
# =============================================================================
set -euo pipefail

cd "$(dirname "$0")/../.."
out=build/model
limit=300
mkdir -p "$out"

command -v rumur >/dev/null || { echo "model: rumur not found" >&2; exit 2; }
command -v gcc >/dev/null || { echo "model: gcc not found" >&2; exit 2; }

failed=0

# Name of a run: the model and its switches
variant_name() {
  local model=$1 setting=$2 pair
  local name=$model
  if [[ $setting != none ]]; then
    for pair in ${setting//,/ }; do name=$name.${pair%%=*}; done
  fi
  echo "$name"
}

# -----------------------------------------------------------------------------
# Build of one run: the model with its switch settings, the verifier and its
# compiled checker. A failed build leaves no checker behind.
# -----------------------------------------------------------------------------

build() {
  local model=$1 setting=$2
  local name
  name=$(variant_name "$model" "$setting")
  local source=dv/protocol/$model.m
  rm -f "$out/$name"

  # Settings NAME=VALUE, comma separated, build a variant with those
  # constants changed
  if [[ $setting != none ]]; then
    local pair switch value
    cp "$source" "$out/$name.variant.m"
    for pair in ${setting//,/ }; do
      switch=${pair%%=*} value=${pair#*=}
      grep -Eq "^  $switch : (true|false);" "$source" ||
        { echo "switch $switch not found" >"$out/$name.rumur.log"; return; }
      sed -Ei "s/^  $switch : (true|false);/  $switch : $value;/" "$out/$name.variant.m"
    done
    mv "$out/$name.variant.m" "$out/$name.m"
    source=$out/$name.m
  fi

  rumur --deadlock-detection stuttering --pack-state off \
    --output "$out/$name.c" "$source" >"$out/$name.rumur.log" 2>&1 &&
    gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.gcc.log" 2>&1 ||
    rm -f "$out/$name"
}

# -----------------------------------------------------------------------------
# One run: model, switch setting or none, expected result
# -----------------------------------------------------------------------------

run() {
  local model=$1 setting=$2 expect=$3
  local name
  name=$(variant_name "$model" "$setting")

  if [[ ! -x $out/$name ]]; then
    echo "FAIL $name: does not build, see $out"
    failed=1
    return
  fi

  local status=0
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1 || status=$?
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$out/$name.log" || true)

  if ((status == 124)); then
    echo "FAIL $name: ran past $limit s"
    failed=1
  elif [[ $expect == pass ]]; then
    if ((status == 0)) && grep -q 'No error found' "$out/$name.log"; then
      if grep -q 'cover .* hit 0 times' "$out/$name.log"; then
        echo "FAIL $name: a cover point was never hit"
        failed=1
      else
        echo "PASS $name: no error, $states"
      fi
    else
      echo "FAIL $name: $(grep -A2 'error trace for the error' "$out/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')"
      failed=1
    fi
  else
    if ((status == 1)) && grep -q 'error trace for the error' "$out/$name.log"; then
      echo "PASS $name: fails as expected, $(grep -A2 'error trace for the error' "$out/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')"
    else
      echo "FAIL $name: expected a counterexample, status $status"
      failed=1
    fi
  fi
}

runs=(
  "ownership      none                                      pass"
  "ownership      FIX_ABORT_ORDER=false,CONVERT_STALE=false fail"
  "ownership      HAND_QUIET=false                          fail"
  "ownership      RETURN_CHECK=false                        fail"
  "issue_pipeline none                                      pass"
  "issue_pipeline FIX_FAST_START=false                      fail"
)

# The compiles are single-threaded and run side by side, and the checkers,
# which use every core, one after another
for line in "${runs[@]}"; do
  read -r model setting _ <<<"$line"
  build "$model" "$setting" &
done
wait

for line in "${runs[@]}"; do
  read -r model setting expect <<<"$line"
  run "$model" "$setting" "$expect"
done

exit $failed
