#!/usr/bin/env bash
# Memory port unit test
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../../.." && pwd)
build_dir="$repo/build/hist_axi"
scale=4
jobs=2
seed=""
rtl="$repo/rtl/hist"
checkers=1
selected=()

# Name, PENDING, BIN_W, RINGS_MAX, seed
builds=(
  "default 64 16 128 3101"
  "small 4 16 16 3102"
  "wide 16 32 64 3103"
  "odd 13 16 48 3104"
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
  "$rtl/thy_hist_pkg.sv"
  "$rtl/thy_hist_mem_if.sv"
  "$rtl/thy_hist_clear_if.sv"
  "$rtl/thy_hist_bank_if.sv"
  "$rtl/thy_hist_count_if.sv"
  "$rtl/thy_hist_fifo.sv"
  "$rtl/thy_hist_clear.sv"
  "$rtl/thy_hist_axi.sv"
)
if [ "$checkers" -eq 1 ]; then
  sources+=("$rtl/chk/thy_hist_clear_chk.sv" "$rtl/chk/thy_hist_axi_chk.sv")
else
  echo "run: building without the bound checkers"
fi
sources+=("$here/tb_axi.sv")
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
  read -r name pending bin_w rings build_seed <<< "$entry"
  if [ ${#selected[@]} -gt 0 ] && [[ ! " ${selected[*]} " == *" $name "* ]]; then
    continue
  fi
  run_seed=${seed:-$build_seed}
  folder="$build_dir/$name"
  mkdir -p "$folder"

  # Build
  echo "run: $name PENDING $pending BIN_W $bin_w RINGS_MAX $rings, verilating"
  started=$(date +%s)
  if ! verilator --binary --timing --assert -j "$jobs" \
    -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -DTHY_HIST_PENDING="$pending" -DTHY_HIST_BIN_W="$bin_w" -DTHY_HIST_RINGS_MAX="$rings" \
    --top-module tb_axi --Mdir "$folder/obj" -o tb_axi \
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
  "$folder/obj/tb_axi" +seed="$run_seed" +scale="$scale" \
    +verilator+rand+reset+2 +verilator+seed+"$run_seed" 2>&1 | tee "$folder/run.log" | sed 's/^/  /'
  code=${PIPESTATUS[0]}
  if [ "$code" -eq 0 ] && grep -q '^tb_axi PASS$' "$folder/run.log"; then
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
echo "hist-axi-unit: $passed passed, ${#failed[@]} failed"
if [ ${#failed[@]} -gt 0 ]; then
  echo "run: FAIL ${failed[*]}"
  [ "$build_failed" -eq 1 ] && exit 3
  exit 1
fi
echo "run: PASS"
