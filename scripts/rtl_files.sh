#!/usr/bin/env bash
# the design's source files from the file lists, without bound checkers; --synth also drops the macro models
root=$(cd "$(dirname "$0")/.." && pwd)
expand() {
  while read -r line; do
    [[ -z "$line" || "$line" == \#* ]] && continue
    if [[ "$line" == -f* ]]; then
      expand < "$root/${line#-f }"
    else
      echo "$root/$line"
    fi
  done
}
files=$({ expand < "$root/rtl/pkg/pkg.f"; expand < "$root/rtl/mdn.f"; } | grep -v '_chk\.sv$')
if [[ "${1:-}" == "--synth" ]]; then
  files=$(echo "$files" | grep -v '/sim/')
fi
echo "$files" | tr '\n' ' '
