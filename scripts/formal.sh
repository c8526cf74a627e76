#!/usr/bin/env bash
# every SymbiYosys proof under dv/formal, run on a copy in build/formal; an undecided task is a failure
set -euo pipefail
cd "$(dirname "$0")/.."
command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
root=$PWD
status=0
shopt -s nullglob
proofs=(dv/formal/*/*.sby)
if [[ ${#proofs[@]} == 0 ]]; then
  echo "formal: no proofs found"
  exit 1
fi
for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  work=$root/build/formal/$name
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$(dirname "$proof")"/. "$work"/
  log=$work/sby.log
  (cd "$work" && sby -f "$name.sby" > "$log" 2>&1) || true
  if grep -q -E "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" "$log" || ! grep -q "DONE (PASS" "$log"; then
    grep -E "DONE \(|summary" "$log" | tail -10
    echo "FAIL $name"
    status=1
  else
    echo "PASS $name: $(grep -c 'DONE (PASS' "$log") tasks"
  fi
done
exit $status
