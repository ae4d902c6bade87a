#!/usr/bin/env bash
# Print a file list with nested -f lists inlined and ${OMR_ROOT} expanded.
# OMR_RTL_ROOT, when set, replaces ${OMR_ROOT}/rtl (a mutant copy of the RTL).
root=$(cd "$(dirname "$0")/.." && pwd)
rtl_root=${OMR_RTL_ROOT:-$root/rtl}
rtl_prefix='${OMR_ROOT}/rtl/'
flatten() {
  local line
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line//"$rtl_prefix"/$rtl_root/}
    line=${line//\$\{OMR_ROOT\}/$root}
    case "$line" in
      -f\ *) flatten "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}
flatten "$1"
