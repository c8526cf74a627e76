#!/usr/bin/env bash
# the RTL source list for synthesis: the simulation file lists without the macro models
root=$1
expand() {
  while read -r line; do
    [[ -z "$line" ]] && continue
    if [[ "$line" == -f* ]]; then
      expand < "$root/${line#-f }"
    else
      echo "$root/$line"
    fi
  done
}
{ expand < "$root/rtl/pkg/pkg.f"; expand < "$root/rtl/mdn.f"; } | grep -v '/sim/' | tr '\n' ' '
