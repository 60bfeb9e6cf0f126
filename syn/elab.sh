#!/usr/bin/env bash
# Yosys elaboration check of one build
set -euo pipefail

defines="$1"
out="$2"
mkdir -p "$out"
export TMPDIR=/tmp

args=""
for define in $defines; do
  args="$args -D$define"
done

echo "elab: $defines"
yosys -q -l "$out/elab.log" -p "
  read_slang $args -f rtl/thy.f dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeregfile_128x64.sv --top thy_top
  hierarchy -check -top thy_top
  proc
  flatten
  opt_clean
  check -assert -noinit
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  tee -o $out/stat.txt stat
" || { echo "elab: FAIL ($defines), see $out/elab.log"; exit 1; }
echo "elab: PASS ($defines)"
