#!/usr/bin/env bash
# Yosys elaboration check of one build
set -euo pipefail

defines="$1"
out="$2"
filelist="${3:-rtl/thy.f}"
top="${4:-thy_top}"
mkdir -p "$out"
export TMPDIR=/tmp

args=""
for define in $defines; do
  args="$args -D$define"
done

echo "elab: $top $defines"
yosys -q -l "$out/elab.log" -p "
  read_slang $args -f $filelist dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeregfile_128x64.sv --top $top
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  check -assert -noinit
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  tee -o $out/stat.txt stat
" || { echo "elab: FAIL ($top $defines), see $out/elab.log"; exit 1; }
echo "elab: PASS ($top $defines)"
