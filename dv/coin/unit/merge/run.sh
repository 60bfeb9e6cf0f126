#!/usr/bin/env bash
# Merge tree unit test
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../../.." && pwd)
build_dir="$repo/build/coin_merge"
scale=4
jobs=2
seed=""
rtl="$repo/rtl/coin"
checkers=1
selected=()

# Name, N_STREAMS, STREAM_DEPTH, MAX_GROUP, OPENER_DEPTH, seed
builds=(
  "n2 2 8 4 16 2101"
  "n3 3 8 4 16 2102"
  "n5 5 8 4 16 2103"
  "n13 13 16 5 32 2104"
  "n33 33 16 8 64 2105"
  "n48 48 32 8 64 2106"
  "n64 64 64 16 64 2107"
)

usage() {
  echo "usage: run.sh [--build NAME]... [--build-dir DIR] [--seed N] [--scale N] [--jobs N]"
  echo "              [--rtl DIR] [--no-checkers]"
  echo "builds: $(for entry in "${builds[@]}"; do printf '%s ' "${entry%% *}"; done)"
}

# Read the options
while [ $# -gt 0 ]; do
  case "$1" in
    --build) selected+=("$2"); shift 2 ;;
    --build-dir) build_dir="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --scale) scale="$2"; shift 2 ;;
    --jobs) jobs="$2"; shift 2 ;;
    --rtl) rtl="$2"; shift 2 ;;
    --no-checkers) checkers=0; shift ;;
    -h | --help) usage; exit 0 ;;
    *) usage; echo "run: FAIL, unknown option $1"; exit 1 ;;
  esac
done
for name in "${selected[@]}"; do
  if [[ ! " $(for entry in "${builds[@]}"; do printf '%s ' "${entry%% *}"; done)" == *" $name "* ]]; then
    usage
    echo "run: FAIL, unknown build $name"
    exit 1
  fi
done
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)

# Every source is required
sources=(
  "$rtl/thy_coin_pkg.sv"
  "$rtl/thy_coin_leaf_if.sv"
  "$rtl/thy_coin_payload_if.sv"
  "$rtl/thy_coin_merged_if.sv"
  "$rtl/thy_coin_count_if.sv"
  "$rtl/thy_coin_merge_node.sv"
  "$rtl/thy_coin_merge.sv"
)
if [ "$checkers" -eq 1 ]; then
  sources+=("$rtl/chk/thy_coin_merge_node_chk.sv" "$rtl/chk/thy_coin_merge_chk.sv")
else
  echo "run: building without the bound checkers"
fi
sources+=("$here/tb_merge.sv")
for file in "${sources[@]}"; do
  if [ ! -f "$file" ]; then
    echo "run: FAIL, missing $file"
    exit 3
  fi
done
for tool in verilator make g++; do
  if ! command -v "$tool" > /dev/null; then
    echo "run: FAIL, $tool not found"
    exit 3
  fi
done

passed=0
failed=()
build_failed=0
for entry in "${builds[@]}"; do
  read -r name streams depth group openers build_seed <<< "$entry"
  if [ ${#selected[@]} -gt 0 ] && [[ ! " ${selected[*]} " == *" $name "* ]]; then
    continue
  fi
  run_seed=${seed:-$build_seed}
  folder="$build_dir/$name"
  mkdir -p "$folder"

  # Build
  echo "run: $name N_STREAMS $streams STREAM_DEPTH $depth, verilating"
  started=$(date +%s)
  if ! verilator --binary --timing --assert -j "$jobs" \
    -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -DTHY_COIN_N_STREAMS="$streams" -DTHY_COIN_STREAM_DEPTH="$depth" \
    -DTHY_COIN_MAX_GROUP="$group" -DTHY_COIN_OPENER_DEPTH="$openers" \
    --top-module tb_merge --Mdir "$folder/obj" -o tb_merge \
    "${sources[@]}" > "$folder/build.log" 2>&1; then
    tail -n 30 "$folder/build.log"
    echo "run: $name FAIL, build"
    failed+=("$name/build")
    build_failed=1
    continue
  fi
  echo "run: $name built in $(($(date +%s) - started)) s"

  # Run
  started=$(date +%s)
  "$folder/obj/tb_merge" +seed="$run_seed" +scale="$scale" \
    +verilator+rand+reset+2 +verilator+seed+"$run_seed" 2>&1 | tee "$folder/run.log" | sed 's/^/  /'
  code=${PIPESTATUS[0]}
  if [ "$code" -eq 0 ] && grep -q '^tb_merge PASS$' "$folder/run.log"; then
    echo "run: $name PASS in $(($(date +%s) - started)) s"
    passed=$((passed + 1))
  else
    echo "run: $name FAIL (exit $code, seed $run_seed)"
    failed+=("$name")
  fi
done

# Summary
total=$((passed + ${#failed[@]}))
if [ "$total" -eq 0 ]; then
  echo "run: FAIL, no build selected"
  exit 1
fi
echo "coin-unit: $passed passed, ${#failed[@]} failed"
if [ ${#failed[@]} -gt 0 ]; then
  echo "run: FAIL ${failed[*]}"
  [ "$build_failed" -eq 1 ] && exit 3
  exit 1
fi
echo "run: PASS"
