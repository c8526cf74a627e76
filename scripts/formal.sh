#!/usr/bin/env bash
# every SymbiYosys proof under dv/formal; an undecided proof is a failure
set -euo pipefail
cd "$(dirname "$0")/.."
command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
mkdir -p build/formal
status=0
shopt -s nullglob
proofs=(dv/formal/*/*.sby)
if [[ ${#proofs[@]} == 0 ]]; then
  echo "formal: no proofs found"
  exit 1
fi
for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  dir=$(dirname "$proof")
  if (cd "$dir" && sby -f -d "../../../build/formal/$name" "$(basename "$proof")" > "../../../build/formal/$name.log" 2>&1) \
     && grep -q "DONE (PASS" "build/formal/$name.log"; then
    echo "PASS $name"
  else
    tail -5 "build/formal/$name.log"
    echo "FAIL $name"
    status=1
  fi
done
exit $status
