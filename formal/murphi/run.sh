#!/usr/bin/env bash
# Murphi models of the pending table protocol
set -uo pipefail
cd "$(dirname "$0")"

BUILD_DIR=$(realpath -m "${MURPHI_BUILD:-../../build/murphi}")
LIMIT=${MURPHI_LIMIT:-300}
THREADS=${MURPHI_THREADS:-2}

# Each run is name, model, constant settings and the expected result: pass,
# or the text of the error that the protocol as first written must raise
RUNS=(
  "pipeline_frames|thy_hist_pipeline|OVERLAP_FRAMES=false FRAME_RECORDS=5|pass"
  "pipeline_swaps|thy_hist_pipeline|OVERLAP_FRAMES=true FRAME_RECORDS=2|pass"
  "message_frames|thy_hist_message|OVERLAP_FRAMES=false FRAME_RECORDS=3|pass"
  "message_swaps|thy_hist_message|OVERLAP_FRAMES=true FRAME_RECORDS=2|pass"
  "pipeline_saturated_at_issue|thy_hist_pipeline|OVERLAP_FRAMES=false FRAME_RECORDS=3 SATURATED_AT_RESPONSE=false|invariant \"a closed bank holds nothing\" failed"
  "message_saturated_at_issue|thy_hist_message|OVERLAP_FRAMES=false FRAME_RECORDS=3 SATURATED_AT_RESPONSE=false|invariant \"a closed bank holds nothing\" failed"
  "message_clear_dirty_at_error|thy_hist_message|CLEAR_WAITS_FOR_RESPONSES=false|B on the clear ID with no burst outstanding"
  "message_base_write_in_clear|thy_hist_message|IDLE_INCLUDES_CLEAR=false|read of undefined value in memory"
)

# Install the checker when it is missing
if ! command -v rumur > /dev/null; then
  echo "model: rumur missing, installing the Debian package"
  apt-get update -q > /dev/null && apt-get install -y -q rumur > /dev/null
fi
if ! command -v rumur > /dev/null; then
  echo "model: FAIL, rumur could not be installed"
  exit 1
fi
echo "model: $(rumur --version)"

mkdir -p "$BUILD_DIR"
declare -a ROWS
failures=0

# Copy a model with its constants set, failing on a constant it lacks
configure() {
  local source=$1 target=$2 setting name value
  cp "$source" "$target"
  for setting in $3; do
    name=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $name: " "$target"; then
      echo "model:   $source has no constant $name"
      return 1
    fi
    sed -i "s/^  $name: .*;/  $name: $value;/" "$target"
  done
}

for run in "${RUNS[@]}"; do
  IFS='|' read -r name model settings expect <<< "$run"
  echo "model: $name running ($model, ${settings:-defaults})"
  start=$(date +%s)
  base="$BUILD_DIR/$name"
  log="$base.log"
  result=""

  # Generate, compile and check
  if ! configure "$model.m" "$base.m" "$settings"; then
    result="ERROR"
  elif ! rumur --quiet --threads "$THREADS" --output "$base.c" "$base.m" > "$base.gen.log" 2>&1; then
    result="ERROR"
    sed 's/^/model:   /' "$base.gen.log" | head -n 5
  elif ! cc -O2 -mcx16 -o "$base" "$base.c" -lpthread > "$base.cc.log" 2>&1; then
    result="ERROR"
    sed 's/^/model:   /' "$base.cc.log" | head -n 5
  else
    timeout "$LIMIT" stdbuf -oL "$base" > "$log" 2>&1
    code=$?
    if [ "$code" -eq 124 ]; then
      result="TIMEOUT"
    elif [ "$expect" = "pass" ]; then
      if [ "$code" -eq 0 ] && grep -q "No error found" "$log"; then
        result="PASS"
      else
        result="FAIL"
        grep -m 1 -A 2 "error trace for the error" "$log" | tail -n 1 | sed 's/^\s*/model:   /'
      fi
    elif [ "$code" -ne 0 ] && grep -qF "$expect" "$log"; then
      result="PASS"
      echo "model:   counterexample found: $expect"
    else
      result="FAIL"
      echo "model:   the expected counterexample was not found: $expect"
    fi
  fi

  seconds=$(($(date +%s) - start))
  states=$(grep -oE "^\s*[0-9]+ states, " "$log" 2> /dev/null | tail -n 1 | tr -dc '0-9')
  [ "$result" = "PASS" ] || failures=$((failures + 1))
  echo "model: $name $result, ${states:-?} states in ${seconds}s"
  ROWS+=("$(printf '%-30s %-8s %10s states %6ss' "$name" "$result" "${states:-?}" "$seconds")")
done

# Summarize
echo "model: summary"
for row in "${ROWS[@]}"; do
  echo "model:   $row"
done
if [ "$failures" -ne 0 ]; then
  echo "model: FAIL ($failures of ${#RUNS[@]})"
  exit 1
fi
echo "model: PASS"
