#!/usr/bin/env bash
# Layout of one design at one build
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: run.sh DESIGN BUILD \"DEFINES\" WORK_DIR" >&2
  exit 2
fi
design="$1"
build="$2"
defines="$3"
work="$(realpath -m "$4")"
root="$(cd "$(dirname "$0")/../.." && pwd)"
flow="${FLOW_HOME:-/opt/orfs/flow}"
cores="${NUM_CORES:-3}"
mkdir -p "$work"
rm -f "$work/verdict.txt"

# Run the flow from synthesis to the final report
# Drop the caller's make flags, because the flow's rules for its side-effect
# files (2_1_floorplan.sdc and others) fail under -j and -k.
flow() {
  TMPDIR=/tmp TERM=xterm env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$flow" \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="$cores" \
    THY_DESIGN="$design" THY_DEFS="$defines" "$@"
}

# Take turns at detailed routing where THY_ROUTE_LOCK names a lock file,
# because two large detailed routes at once outgrow a 24 GB machine
run_flow() {
  if [ -z "${THY_ROUTE_LOCK:-}" ]; then
    flow finish
    return
  fi
  flow grt || return
  echo "pnr: $design waiting for $THY_ROUTE_LOCK before detailed routing"
  exec 9>"$THY_ROUTE_LOCK"
  flock 9
  flow finish
}

echo "pnr: $design at the $build build in $work"
start=$(date +%s)
set +e
run_flow 2>&1 |
  tee "$work/flow.log" | sed -un -e "s/^Running .*, stage \(.*\)/pnr: $design stage \1/p;t" -e "/^pnr: /p"
status=${PIPESTATUS[0]}
set -e
echo "pnr: flow exit $status after $(( ($(date +%s) - start) / 60 )) min, log in $work/flow.log"

# Judge the run, even a failed one, so the stage reached is printed
verdict=0
python3 "$root/syn/pnr/verdict.py" --work "$work" --design "$design" --build "$build" || verdict=$?
if [ "$status" -ne 0 ] || [ "$verdict" -ne 0 ]; then
  exit 1
fi
