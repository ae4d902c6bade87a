#!/usr/bin/env bash
# slang lints the whole top at full size and at 64 x 64. Verilator -Wall lints
# the periphery and the core at full size and the whole top at 2 x 2 cores.
# Verilator's run time grows with the number of cores (about ten seconds per
# core), so its whole-top run uses the smallest matrix that still builds every
# level of the hierarchy.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_ROOT=$root
build=$root/build/lint
mkdir -p "$build"
"$root/scripts/flatten_list.sh" "$root/rtl/omr_top.f" >"$build/omr_top.f"
status=0

verilator_lint() {
  local name=$1 top=$2 params=$3
  if timeout 900 verilator --lint-only -Wall $params --top-module "$top" \
    "$root/rtl/lint/waivers.vlt" -f "$build/omr_top.f" >"$build/verilator_$name.log" 2>&1; then
    echo "lint verilator $name: clean"
  else
    grep -E "^%(Warning|Error)" "$build/verilator_$name.log" | head -n 40
    echo "lint verilator $name: FAILED"
    status=1
  fi
}

slang_lint() {
  local name=$1 params=$2
  if timeout 900 slang --top omr_top $params -f "$build/omr_top.f" >"$build/slang_$name.log" 2>&1 &&
    ! grep -q -E "(warning|error):" "$build/slang_$name.log"; then
    echo "lint slang $name: clean"
  else
    grep -E "(warning|error):" "$build/slang_$name.log" | head -n 40
    echo "lint slang $name: FAILED"
    status=1
  fi
}

slang_lint full "-GCORE_ROWS=48 -GCORE_COLS=56"
slang_lint small "-GCORE_ROWS=8 -GCORE_COLS=8"
verilator_lint periphery omr_periphery "-GCORE_ROWS=48 -GCORE_COLS=56"
verilator_lint core omr_core ""
verilator_lint top_2x2 omr_top "-GCORE_ROWS=2 -GCORE_COLS=2"
exit $status
