#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build: full size and 64 x 64.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_ROOT=$root
build=$root/build/lint
mkdir -p "$build"
"$root/scripts/flatten_list.sh" "$root/rtl/omr_top.f" >"$build/omr_top.f"
status=0
for size in full:48:56 small:8:8; do
  IFS=: read -r name rows cols <<<"$size"
  params="-GCORE_ROWS=$rows -GCORE_COLS=$cols"
  if verilator --lint-only -Wall $params --top-module omr_top \
    "$root/rtl/lint/waivers.vlt" -f "$build/omr_top.f" >"$build/verilator_$name.log" 2>&1; then
    echo "lint verilator $name: clean"
  else
    grep -E "^%(Warning|Error)" "$build/verilator_$name.log" | head -n 40
    echo "lint verilator $name: FAILED"
    status=1
  fi
  if slang --top omr_top $params -f "$build/omr_top.f" >"$build/slang_$name.log" 2>&1 &&
    ! grep -q -E "warning|error" "$build/slang_$name.log"; then
    echo "lint slang $name: clean"
  else
    grep -E "warning|error" "$build/slang_$name.log" | head -n 40
    echo "lint slang $name: FAILED"
    status=1
  fi
done
exit $status
