#!/usr/bin/env bash
# yosys reads the whole design and fails on latches, loops, undriven or multiply driven nets
set -euo pipefail
cd "$(dirname "$0")/.."
command -v yosys > /dev/null || { echo "elab: yosys not found"; exit 1; }
mkdir -p build/elab
export TMPDIR=/tmp
files=$(scripts/rtl_files.sh)
# the latch of the clock-gate model is intended, every other latch is a fault
yosys -q -l build/elab/elab.log -p "
  read_slang --keep-hierarchy --unroll-limit=1000000 $files --top mdn_top;
  hierarchy -check -top mdn_top;
  proc;
  check -assert;
  select -assert-none */t:\$dlatch */t:\$adlatch %u */t:\$dlatchsr %u mdn_clock_gate*/* %d;
" || { tail -30 build/elab/elab.log; echo "elab: FAILED"; exit 1; }
echo "elab: passed"
