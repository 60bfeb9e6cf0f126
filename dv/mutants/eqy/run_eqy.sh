#!/usr/bin/env bash
# Equivalence proof of one planted fault
set -uo pipefail

if [ $# -ne 3 ]; then
  echo "usage: run_eqy.sh CONFIG GATE_RTL WORKDIR" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/../../.." && pwd)
config=$(realpath "$1")
gate=$(realpath "$2")
work=$(realpath -m "$3")
name=$(basename "$config" .eqy)
limit=${EQY_LIMIT:-900}
export TMPDIR=/tmp

# Link the product RTL as gold and the faulty copy as gate
rm -rf "$work"
mkdir -p "$work"
ln -s "$root/rtl" "$work/gold"
ln -s "$gate" "$work/gate"
ln -s "$root/dv/macros" "$work/macros"

# Run eqy from the link folder, because the configs name files relative to it
echo "eqy: $name running"
start=$(date +%s)
(cd "$work" && timeout "$limit" eqy -f -d run "$config") > "$work/eqy.log" 2>&1
code=$?
seconds=$(($(date +%s) - start))
if [ "$code" -eq 0 ] && [ -f "$work/run/PASS" ]; then
  echo "eqy: $name PASS in ${seconds}s"
  exit 0
fi
grep -E "ERROR|Failed to prove|FAIL" "$work/eqy.log" | head -n 5 | sed 's/^/eqy:   /'
[ "$code" -eq 124 ] && echo "eqy: $name timed out after ${limit}s"
echo "eqy: $name FAIL in ${seconds}s"
exit 1
