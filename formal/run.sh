#!/usr/bin/env bash
# Formal proofs and their simulation twins
set -uo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
BUILD_DIR=$(realpath -m "${FORMAL_BUILD:-build/formal}")
LIMIT=${FORMAL_LIMIT:-300}
PROOFS=(thy_fifo thy_ingest_frame thy_knn_select thy_ctrl thy_coarse)
DEFINES=(+define+THY_CH_SIDE=6 +define+THY_GRID=16 +define+THY_WIN=5 +define+THY_DOI_BINS=1)
SOURCES=(
  rtl/thy_pkg.sv rtl/thy_prep_if.sv rtl/thy_launch_if.sv rtl/thy_addr_if.sv
  rtl/thy_decision_if.sv rtl/thy_table_if.sv rtl/thy_cfg_if.sv rtl/thy_count_if.sv
  rtl/thy_verdict_if.sv rtl/thy_result_if.sv rtl/thy_time_if.sv rtl/thy_load_if.sv
  rtl/thy_fifo.sv rtl/thy_ram_sp.sv dv/macros/fakeram7_2048x39.sv rtl/thy_ingest_frame.sv
  rtl/thy_knn_select.sv rtl/thy_ctrl_count.sv rtl/thy_ctrl_out.sv rtl/thy_ctrl.sv
  rtl/thy_coarse_sched.sv rtl/thy_coarse.sv
  formal/thy_fifo_prop.sv formal/thy_ingest_frame_prop.sv formal/thy_knn_select_prop.sv
  formal/thy_ctrl_prop.sv formal/thy_coarse_prop.sv formal/thy_prop_tb.sv
)

mkdir -p "$BUILD_DIR"
declare -a ROWS
failures=0

# Run every proof
for proof in "${PROOFS[@]}"; do
  echo "formal: $proof running"
  start=$(date +%s)
  log="$BUILD_DIR/$proof.log"
  # Start sby from formal/, because it resolves the listed files from there
  (cd formal && timeout "$LIMIT" sby -f -d "$BUILD_DIR/$proof" "$proof.sby") > "$log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))
  if [ "$code" -eq 124 ]; then
    result="TIMEOUT"
  elif [ "$code" -eq 0 ] && grep -q "DONE (PASS" "$log"; then
    result="PASS"
  else
    result=$(grep -o "DONE ([A-Z]*" "$log" | tail -n 1 | cut -c7-)
    result=${result:-ERROR}
  fi
  if [ "$result" != "PASS" ]; then
    failures=$((failures + 1))
    grep -E "failed (assertion|assumption)|counterexample" "$log" | sed 's/^/formal:   /'
  fi
  echo "formal: $proof $result in ${seconds}s"
  ROWS+=("$(printf '%-18s %-8s %6ss' "$proof" "$result" "$seconds")")
done

# Build and run the SVA twins under random stimulus
echo "formal: verilator twins building"
start=$(date +%s)
if verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style "${DEFINES[@]}" \
  "${SOURCES[@]}" --top-module thy_prop_tb -Mdir "$BUILD_DIR/verilator" \
  > "$BUILD_DIR/verilator.log" 2>&1 &&
  "$BUILD_DIR/verilator/Vthy_prop_tb" 2>&1 | tee -a "$BUILD_DIR/verilator.log" |
  grep -E "thy_prop_tb|%Error" &&
  grep -q "thy_prop_tb: PASS" "$BUILD_DIR/verilator.log"; then
  result="PASS"
else
  result="FAIL"
  failures=$((failures + 1))
fi
seconds=$(($(date +%s) - start))
echo "formal: verilator twins $result in ${seconds}s"
ROWS+=("$(printf '%-18s %-8s %6ss' "verilator twins" "$result" "$seconds")")

# Summarize
echo "formal: summary"
for row in "${ROWS[@]}"; do
  echo "formal:   $row"
done
if [ "$failures" -ne 0 ]; then
  echo "formal: FAIL ($failures of $((${#PROOFS[@]} + 1)))"
  exit 1
fi
echo "formal: PASS"
