#!/usr/bin/env bash
# synthesis and pre-placement timing of one block with the stock flow (DESIGN_NAME, default mdn_subch)
set -euo pipefail
cd "$(dirname "$0")/.."
[[ -n "${FLOW_HOME:-}" && -d "$FLOW_HOME" ]] || { echo "synth: FLOW_HOME is not set"; exit 1; }
design=${DESIGN_NAME:-mdn_subch}
work=$PWD/build/synth/$design
mkdir -p "$work"
export TMPDIR=/tmp
make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" DESIGN_NAME="$design" \
  FLOW_VARIANT=mdn WORK_HOME="$work" NUM_CORES="$(nproc)" synth
report=$(ls "$work"/reports/asap7/"$design"/mdn/synth_stat.txt 2>/dev/null || true)
[[ -n "$report" ]] || { echo "synth: no synthesis report"; exit 1; }
tail -5 "$report"

# slow-corner libraries of the platform and the register-file macros
platform=$FLOW_HOME/platforms/asap7
libs=$(ls "$platform"/lib/NLDM/asap7sc7p5t_*_RVT_SS_*.lib* "$platform"/lib/NLDM/fakeregfile_*.lib | tr '\n' ' ')
netlist=$(ls "$work"/results/asap7/"$design"/mdn/1_synth.v 2>/dev/null || ls "$work"/results/asap7/"$design"/mdn/1_2_yosys.v)
TIMING_LIBS="$libs" TIMING_NETLIST="$netlist" TIMING_SDC="$PWD/syn/constraint.sdc" DESIGN_NAME="$design" \
  openroad -exit -no_init syn/timing.tcl | tee "$work/timing.txt"
grep -q "worst slack" "$work/timing.txt" || { echo "synth: no timing report"; exit 1; }
