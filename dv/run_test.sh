#!/usr/bin/env bash
# build and run one simulation test: dv/run_test.sh <test dir> <build dir>
set -euo pipefail
test_dir=$1
build_dir=$2
name=$(basename "$test_dir")
seed=${SEED:-1}
mkdir -p "$build_dir"
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(pwd)/build/ccache}
fi
extra=()
if [[ -f "$test_dir/plusargs" ]]; then
  read -r -a extra < "$test_dir/plusargs"
fi
verilator --binary --timing --assert -j 0 -O1 \
  -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -Mdir "$build_dir/obj" -o "V$name" \
  --top-module tb -f "$test_dir/test.f" > "$build_dir/build.log" 2>&1 || {
    tail -40 "$build_dir/build.log"
    echo "FAIL $name (build)"
    exit 1
  }
log="$build_dir/run.log"
if ! "$build_dir/obj/V$name" +verilator+rand+reset+2 +verilator+seed+"$seed" "${extra[@]}" > "$log" 2>&1; then
  tail -30 "$log"
  echo "FAIL $name (exit)"
  exit 1
fi
if ! grep -q "TEST PASSED" "$log" || grep -q -E "%Error|TEST FAILED" "$log"; then
  tail -30 "$log"
  echo "FAIL $name (check)"
  exit 1
fi
echo "PASS $name"
