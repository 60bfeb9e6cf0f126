#!/usr/bin/env bash
# Pending table unit test
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../../.." && pwd)
build_dir="$repo/build/hist_rmw"
scale=4
jobs=2
seed=""
rtl="$repo/rtl/hist"
unit=""
checkers=1
plusargs=()
selected=()

# Name, PENDING, BIN_W, seed
builds=(
  "small 4 16 4101"
  "small32 4 32 4102"
  "default 64 16 4103"
  "wide 16 32 4104"
  "odd 13 16 4105"
)

usage() {
  echo "usage: run.sh [--build NAME]... [--build-dir DIR] [--seed N] [--scale N] [--jobs N]"
  echo "              [--rtl DIR] [--unit DIR] [--no-checkers]"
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
    --unit) unit="$2"; shift 2 ;;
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
unit=${unit:-$rtl}

# Every source is required
sources=(
  "$rtl/thy_hist_pkg.sv"
  "$rtl/thy_hist_update_if.sv"
  "$rtl/thy_hist_mem_if.sv"
  "$rtl/thy_hist_count_if.sv"
  "$rtl/thy_hist_ram_1r1w.sv"
  "$repo/dv/macros/fakeregfile_128x64.sv"
)
shopt -s nullglob
unit_files=("$unit"/thy_hist_rmw*.sv)
checker_files=("$rtl"/chk/thy_hist_rmw*.sv)
shopt -u nullglob
if [ ${#unit_files[@]} -eq 0 ]; then
  echo "run: FAIL, no thy_hist_rmw*.sv in $unit"
  echo "hist-rmw-unit: 0 passed, 1 failed"
  exit 3
fi
sources+=("${unit_files[@]}")
if [ "$checkers" -eq 1 ]; then
  if [ ${#checker_files[@]} -gt 0 ]; then
    sources+=("${checker_files[@]}")
  else
    echo "run: no bound checker for the table in $rtl/chk"
  fi
else
  echo "run: building without the bound checkers"
fi
sources+=("$here/tb_rmw.sv")
for file in "${sources[@]}"; do
  if [ ! -f "$file" ]; then
    echo "run: FAIL, missing $file"
    echo "hist-rmw-unit: 0 passed, 1 failed"
    exit 3
  fi
done
for tool in verilator make g++; do
  if ! command -v "$tool" > /dev/null; then
    echo "run: FAIL, $tool not found"
    echo "hist-rmw-unit: 0 passed, 1 failed"
    exit 3
  fi
done
echo "run: unit $(for file in "${unit_files[@]}" "${checker_files[@]}"; do printf '%s ' "${file#"$repo"/}"; done)"

passed=0
failed=0
failures=()
build_failed=0
for entry in "${builds[@]}"; do
  read -r name pending bin_w build_seed <<< "$entry"
  if [ ${#selected[@]} -gt 0 ] && [[ ! " ${selected[*]} " == *" $name "* ]]; then
    continue
  fi
  run_seed=${seed:-$build_seed}
  folder="$build_dir/$name"
  mkdir -p "$folder"

  # Build
  echo "run: $name PENDING $pending BIN_W $bin_w, verilating"
  started=$(date +%s)
  # Compile without C++ optimization, which builds about four times faster for a short run
  if ! verilator --binary --timing --assert -j "$jobs" \
    -Wno-fatal -Wno-lint -Wno-style \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --x-assign unique --x-initial unique \
    -DTHY_HIST_PENDING="$pending" -DTHY_HIST_BIN_W="$bin_w" \
    --top-module tb_rmw --Mdir "$folder/obj" -o tb_rmw \
    "${sources[@]}" > "$folder/build.log" 2>&1; then
    tail -n 30 "$folder/build.log"
    echo "run: $name FAIL, build"
    failures+=("$name/build")
    failed=$((failed + 1))
    build_failed=1
    continue
  fi
  echo "run: $name built in $(($(date +%s) - started)) s"

  # Run
  started=$(date +%s)
  "$folder/obj/tb_rmw" +seed="$run_seed" +scale="$scale" ${plusargs[@]+"${plusargs[@]}"} \
    +verilator+rand+reset+2 +verilator+seed+"$run_seed" 2>&1 | tee "$folder/run.log" | sed 's/^/  /'
  code=${PIPESTATUS[0]}
  test_passed=$(grep -c '^tb_rmw: test [^ ]* PASS$' "$folder/run.log")
  test_failed=$(grep -c '^tb_rmw: test [^ ]* FAIL' "$folder/run.log")
  passed=$((passed + test_passed))
  failed=$((failed + test_failed))
  if [ "$code" -eq 0 ] && [ "$test_failed" -eq 0 ] && grep -q '^tb_rmw PASS$' "$folder/run.log"; then
    echo "run: $name PASS, $test_passed tests in $(($(date +%s) - started)) s"
  else
    # A run that stops early, or fails outside a test, counts one more failure
    if [ "$test_failed" -eq 0 ] || ! grep -q '^tb_rmw \(PASS\|FAIL\)$' "$folder/run.log"; then
      failed=$((failed + 1))
    fi
    echo "run: $name FAIL (exit $code, seed $run_seed)"
    failures+=("$name")
  fi
done

# Summary
if [ $((passed + failed)) -eq 0 ]; then
  echo "run: FAIL, no build selected"
  echo "hist-rmw-unit: 0 passed, 1 failed"
  exit 1
fi
if [ ${#failures[@]} -gt 0 ]; then
  echo "run: FAIL ${failures[*]}"
fi
echo "hist-rmw-unit: $passed passed, $failed failed"
[ "$build_failed" -eq 1 ] && exit 3
[ ${#failures[@]} -gt 0 ] && exit 1
exit 0
