#!/usr/bin/env bash
# Formal proofs and their simulation twins
set -uo pipefail
cd "$(dirname "$0")/.."

export TMPDIR=/tmp
BUILD_DIR=$(realpath -m "${FORMAL_BUILD:-build/formal}")
LIMIT=${FORMAL_LIMIT:-300}
PROOFS=(
  thy_fifo thy_ingest_frame thy_knn_select thy_ctrl thy_coarse
  thy_coin_merge_node thy_coin_merge thy_coin_delay thy_coin_delay_opener8
  thy_coin_delay_opener16 thy_coin_delay_opener16_window3 thy_coin_store
)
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
COIN_DEFINES=(
  +define+THY_COIN_N_STREAMS=4 +define+THY_COIN_STREAM_DEPTH=8
  +define+THY_COIN_MAX_GROUP=4 +define+THY_COIN_OPENER_DEPTH=16
)
COIN_SOURCES=(
  rtl/coin/thy_coin_pkg.sv rtl/coin/thy_coin_cfg_if.sv rtl/coin/thy_coin_store_if.sv
  rtl/coin/thy_coin_leaf_if.sv rtl/coin/thy_coin_payload_if.sv rtl/coin/thy_coin_merged_if.sv
  rtl/coin/thy_coin_opener_if.sv rtl/coin/thy_coin_group_if.sv rtl/coin/thy_coin_accept_if.sv
  rtl/coin/thy_coin_record_if.sv rtl/coin/thy_coin_count_if.sv rtl/coin/thy_coin_ram_1r1w.sv
  rtl/coin/thy_coin_arb.sv rtl/coin/thy_coin_store.sv rtl/coin/thy_coin_merge_node.sv
  rtl/coin/thy_coin_merge.sv rtl/coin/thy_coin_pairs.sv rtl/coin/thy_coin_delay.sv
  formal/thy_coin_merge_node_prop.sv formal/thy_coin_merge_prop.sv
  formal/thy_coin_delay_prop.sv formal/thy_coin_store_prop.sv formal/thy_coin_prop_tb.sv
)

mkdir -p "$BUILD_DIR"
declare -a ROWS
failures=0

# Name the proof depth, unbounded unless the file asks for a bounded check
proof_kind() {
  if grep -q "^mode bmc" "$1"; then
    echo "bounded to depth $(awk '$1 == "depth" {print $2; exit}' "$1")"
  else
    echo "unbounded"
  fi
}

# Run every proof, every task of a file
for proof in "${PROOFS[@]}"; do
  kind=$(proof_kind "formal/$proof.sby")
  echo "formal: $proof running, $kind"
  start=$(date +%s)
  log="$BUILD_DIR/$proof.log"
  # Run the tasks of a file one at a time under a prefix, because sby takes one task per work
  # folder
  if grep -q "^\[tasks\]" "formal/$proof.sby"; then
    place=(-j 1 --prefix "$BUILD_DIR/$proof")
  else
    place=(-d "$BUILD_DIR/$proof")
  fi
  # Start sby from formal/, because it resolves the listed files from there
  (cd formal && timeout "$LIMIT" sby -f "${place[@]}" "$proof.sby") > "$log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))
  done_lines=$(grep -o "DONE ([A-Z]*" "$log")
  if [ "$code" -eq 124 ]; then
    result="TIMEOUT"
  elif [ "$code" -eq 0 ] && [ -n "$done_lines" ] && ! grep -qv "DONE (PASS" <<< "$done_lines"; then
    result="PASS"
  else
    result=$(grep -v "DONE (PASS" <<< "$done_lines" | tail -n 1 | cut -c7-)
    result=${result:-ERROR}
  fi
  if [ "$result" != "PASS" ]; then
    failures=$((failures + 1))
    grep -E "failed (assertion|assumption)|counterexample" "$log" | sed 's/^/formal:   /'
  fi
  echo "formal: $proof $result in ${seconds}s ($kind)"
  ROWS+=("$(printf '%-24s %-8s %6ss  %s' "$proof" "$result" "$seconds" "$kind")")
done

# Build and run one set of SVA twins under random stimulus
run_twins() {
  local name=$1 top=$2
  shift 2
  local dir="$BUILD_DIR/$top" result start seconds
  echo "formal: $name building"
  start=$(date +%s)
  if verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style "$@" \
    --top-module "$top" -Mdir "$dir" > "$dir.log" 2>&1 &&
    "$dir/V$top" 2>&1 | tee -a "$dir.log" | grep -E "$top|%Error" &&
    grep -q "$top: PASS" "$dir.log"; then
    result="PASS"
  else
    result="FAIL"
    failures=$((failures + 1))
  fi
  seconds=$(($(date +%s) - start))
  echo "formal: $name $result in ${seconds}s"
  ROWS+=("$(printf '%-24s %-8s %6ss' "$name" "$result" "$seconds")")
}

run_twins "verilator twins" thy_prop_tb "${DEFINES[@]}" "${SOURCES[@]}"
run_twins "coin twins" thy_coin_prop_tb "${COIN_DEFINES[@]}" +incdir+formal "${COIN_SOURCES[@]}"

# Summarize
echo "formal: summary"
for row in "${ROWS[@]}"; do
  echo "formal:   $row"
done
if [ "$failures" -ne 0 ]; then
  echo "formal: FAIL ($failures of $((${#PROOFS[@]} + 2)))"
  exit 1
fi
echo "formal: PASS"
