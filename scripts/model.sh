#!/usr/bin/env bash
# model-check the write buffer ordering rules with rumur
set -euo pipefail
out=${BUILD:-build}/model
mkdir -p "$out"
command -v rumur >/dev/null || { echo "FAIL model: rumur not found"; exit 1; }
command -v gcc >/dev/null || { echo "FAIL model: gcc not found"; exit 1; }
status=0

run() {
  local name=$1 src=$2
  rumur --deadlock-detection stuck --output "$out/$name.c" "$src" > "$out/$name.gen.log" 2>&1 || {
    echo "FAIL $name (rumur)"; status=1; return; }
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1 || {
    echo "FAIL $name (compile)"; status=1; return; }
  local start=$SECONDS
  if ! timeout 300 "$out/$name" > "$out/$name.log" 2>&1; then
    tail -20 "$out/$name.log"
    echo "FAIL $name"
    status=1
    return
  fi
  if ! grep -q "No error found" "$out/$name.log"; then
    echo "FAIL $name (no result)"
    status=1
    return
  fi
  echo "PASS $name: $(grep -E 'states, .* rules fired' "$out/$name.log" | tr -s ' \t' ' ') ($((SECONDS - start)) s wall)"
}

run wbuf_msg dv/model/mdn_wbuf_msg.m
run wbuf_cycle dv/model/mdn_wbuf_cycle.m
# one line with a fourth request, so a line sees read, write-back and two writes
sed -e 's/^  NUM_LINES: 2;/  NUM_LINES: 1;/' -e 's/^  NUM_ENTRIES: 3;/  NUM_ENTRIES: 2;/' \
  -e 's/^  MAX_REQ: 3;/  MAX_REQ: 4;/' dv/model/mdn_wbuf_cycle.m > "$out/mdn_wbuf_cycle_line.m"
if grep -q "^  MAX_REQ: 4;" "$out/mdn_wbuf_cycle_line.m" && grep -q "^  NUM_LINES: 1;" "$out/mdn_wbuf_cycle_line.m"; then
  run wbuf_cycle_line "$out/mdn_wbuf_cycle_line.m"
else
  echo "FAIL wbuf_cycle_line (constants not found)"
  status=1
fi
exit $status
