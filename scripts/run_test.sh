#!/usr/bin/env bash
# Build and run one testbench: scripts/run_test.sh NAME [SEED]
# A test lives in dv/tests/NAME with files.f (its sources, after the RTL of
# rtl/omr_rtl.f or of the list named in rtl.f) and optional plusargs in args.
set -euo pipefail
name=$1
seed=${2:-1}
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$root/dv/tests/$name
build=$root/build/tests/$name
export OMR_ROOT=$root
rtl_list=$root/rtl/omr_rtl.f
[ -f "$dir/rtl.f" ] && rtl_list=$dir/rtl.f
top=tb_$name
[ -f "$dir/top" ] && top=$(cat "$dir/top")
args=""
[ -f "$dir/args" ] && args=$(cat "$dir/args")
vflags=""
[ -f "$dir/vflags" ] && vflags=$(cat "$dir/vflags")
mkdir -p "$build"
verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -j "$(nproc)" --Mdir "$build/obj" --top-module "$top" \
  -f "$rtl_list" -f "$dir/files.f" $vflags >"$build/build.log" 2>&1 || {
  tail -n 40 "$build/build.log"
  echo "BUILD FAILED: $name"
  exit 2
}
cd "$build"
timeout 1200 "./obj/V$top" +verilator+rand+reset+2 +verilator+seed+"$seed" $args 2>&1 | tee "$build/run.log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ] || grep -q -E "^(%Error|%Fatal)|FAIL|Assertion failed" "$build/run.log" || ! grep -q "^TEST PASSED" "$build/run.log"; then
  echo "TEST FAILED: $name"
  exit 1
fi
echo "TEST OK: $name"
