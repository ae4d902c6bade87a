#!/usr/bin/env bash
# slang lints the whole top at full size and at 64 x 64. Verilator -Wall lints
# the periphery, the core at every buffer depth tested, the whole top at 2 x 2
# cores, and the whole top at 64 x 64 and 192 x 224 with each core replaced by
# the wrapper of its Verilator library. Verilator lints every core instance on
# its own (about ten seconds each), so the core body is linted once by itself.
# The full-size top with wrappers needs over 6 GB and 6 minutes, so slang alone
# lints it at full size.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_ROOT=$root
build=$root/build/lint
mkdir -p "$build"
"$root/scripts/flatten_list.sh" "$root/rtl/omr_top.f" >"$build/omr_top.f"
status=0

verilator_lint() {
  local name=$1 top=$2 params=$3 list=${4:-$build/omr_top.f} extra=${5:-}
  if timeout 900 verilator --lint-only -Wall $params $extra --top-module "$top" \
    "$root/rtl/lint/waivers.vlt" -f "$list" >"$build/verilator_$name.log" 2>&1; then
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

# CORE WRAPPER
# The library wrapper has the core's ports and no body. It is generated, so
# only its own file is waived.
core_files='/(omr_pixel_region|omr_core_config|omr_core_readout|omr_core|omr_column_stage)\.sv$'
grep -E -- "$core_files|^\+incdir|/pkg/|/wrap/" "$build/omr_top.f" >"$build/core.f"
grep -v -E -- "$core_files" "$build/omr_top.f" >"$build/parent.f"
rm -rf "$build/core_library"
if verilator --cc --lib-create omr_core --top-module omr_core -Wno-fatal -Wno-lint -Wno-style \
  --Mdir "$build/core_library" -f "$build/core.f" >"$build/core_library.log" 2>&1 &&
  [ -f "$build/core_library/omr_core.sv" ]; then
  # The wrapper drives every output from every input and has no parameters,
  # so the column around it shows a false ready loop and an unused depth. The
  # whole-body lint at 2 x 2 cores checks both for real.
  cat >"$build/core_library.vlt" <<'VLT'
`verilator_config
lint_off -file "*/core_library/omr_core.sv"
lint_off -rule UNOPTFLAT -file "*/rtl/matrix/omr_column.sv" -match "*bus_ready*"
lint_off -rule UNUSEDPARAM -file "*/rtl/matrix/omr_column.sv" -match "*BUFFER_DEPTH*"
VLT
  echo "$build/core_library/omr_core.sv" >>"$build/parent.f"
  wrapper="$build/core_library.vlt -Wno-PINNOTFOUND"
else
  echo "lint verilator core wrapper: FAILED"
  status=1
  wrapper=""
fi

split_lint() {
  if [ -n "$wrapper" ]; then
    verilator_lint "$1" omr_top "$2" "$build/parent.f" "$wrapper"
  else
    echo "lint verilator $1: FAILED (no core wrapper)"
    status=1
  fi
}

slang_lint full "-GCORE_ROWS=48 -GCORE_COLS=56"
slang_lint small "-GCORE_ROWS=8 -GCORE_COLS=8"
verilator_lint periphery omr_periphery "-GCORE_ROWS=48 -GCORE_COLS=56"
verilator_lint core omr_core ""
verilator_lint core_depth4 omr_core "-GBUFFER_DEPTH=4"
verilator_lint core_depth16 omr_core "-GBUFFER_DEPTH=16"
verilator_lint top_2x2 omr_top "-GCORE_ROWS=2 -GCORE_COLS=2"
split_lint top_8x8 "-GCORE_ROWS=8 -GCORE_COLS=8"
split_lint top_24x28 "-GCORE_ROWS=24 -GCORE_COLS=28"
exit $status
