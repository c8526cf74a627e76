#!/usr/bin/env bash
# verilator -Wall and slang on the shipped build and on the formal-size subchannel
set -euo pipefail
cd "$(dirname "$0")/.."
for tool in verilator slang; do
  command -v "$tool" > /dev/null || { echo "lint: $tool not found"; exit 1; }
done

status=0
run() {
  echo "lint: $*"
  if ! "$@" > build/lint.log 2>&1; then
    cat build/lint.log
    status=1
  elif grep -q -E "^%(Warning|Error)|: (warning|error):" build/lint.log; then
    cat build/lint.log
    status=1
  fi
}

mkdir -p build
run verilator --lint-only -Wall rtl/lint.vlt -f rtl/pkg/pkg.f -f rtl/mdn.f --top-module mdn_top
run verilator --lint-only -Wall +define+MDN_FORMAL_SIZE rtl/lint.vlt -f rtl/pkg/pkg.f -f rtl/mdn.f --top-module mdn_subch
run slang --quiet -Wextra -f rtl/pkg/pkg.f -f rtl/mdn.f --top mdn_top
run slang --quiet -Wextra -DMDN_FORMAL_SIZE -f rtl/pkg/pkg.f -f rtl/mdn.f --top mdn_subch
exit $status
