#!/usr/bin/env bash
# Build and run one testbench: scripts/run_test.sh NAME [SEED]
# A test lives in dv/tests/NAME with files.f (its sources, after the RTL of
# rtl/omr_rtl.f or of the list named in rtl.f) and optional plusargs in args.
# OMR_RTL_ROOT builds against a copy of rtl/, OMR_TEST_BUILD moves the build.
# The core library stays shared even then, because its key hashes its sources.
# Tests with the same sources, top and flags share one build. OMR_TEST_RUN
# moves only the run folder and keeps the shared build.
# A file core_library in the test folder builds omr_core once as a Verilator
# library (buffer depth from -GBUFFER_DEPTH in vflags) and links every core
# instance to it. Verilator otherwise schedules each core instance on its own,
# and its hierarchical build ignores blocks that have parameters.
# OMR_COVERAGE=1 adds line, branch and cover-point coverage (outside dv/ and
# the exclusions of dv/coverage/exclusions.vlt) and writes coverage.dat. A
# test folder with a file coverage_off, which holds the reason, builds without.
set -euo pipefail
name=$1
seed=${2:-1}
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$root/dv/tests/$name
export OMR_ROOT=$root
rtl_list=$root/rtl/omr_rtl.f
[ -f "$dir/rtl.f" ] && rtl_list=$dir/rtl.f
top=tb_$name
[ -f "$dir/top" ] && top=$(cat "$dir/top")
args=""
[ -f "$dir/args" ] && args=$(cat "$dir/args")
vflags=""
[ -f "$dir/vflags" ] && vflags=$(cat "$dir/vflags")

# The C++ of the clocked code is compiled at -O1 instead of Verilator's -Os. A
# 56-column merge tree then builds in a quarter of the time, and the chip
# simulates a fifth faster. The start-up code stays at -O0, because its large
# functions take minutes each at -O1.
common_flags="--timing --assert -O2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1"
common_flags="$common_flags -Wno-fatal -Wno-lint -Wno-style"
# The RTL has no timescale of its own and takes the testbench's as the default.
common_flags="$common_flags --timescale 1ns/1ps"
common_flags="$common_flags --x-assign unique --x-initial unique ${OMR_VFLAGS:-}"
run_flags=""
# The core library is built without coverage, because counts read back from
# a Verilator library come out as garbage. Its files are covered by the tests
# that build the core as plain RTL.
library_flags=$common_flags
if [ "${OMR_COVERAGE:-0}" = 1 ] && [ ! -f "$dir/coverage_off" ]; then
  common_flags="$common_flags --coverage-line --coverage-user $root/dv/coverage/exclusions.vlt"
  run_flags="+verilator+coverage+file+coverage.dat"
  common_key=$(sha1sum <"$root/dv/coverage/exclusions.vlt" | cut -c1-16)
fi

lists=$(mktemp)
"$root/scripts/flatten_list.sh" "$rtl_list" >"$lists.rtl"
"$root/scripts/flatten_list.sh" "$dir/files.f" >"$lists.files"
key=$( (cat "$lists.rtl" "$lists.files"; echo "$top $vflags $common_flags ${common_key:-}") |
  sha1sum | cut -c1-16)
if [ -n "${OMR_TEST_BUILD:-}" ]; then
  build=$OMR_TEST_BUILD
  objects=$build/obj
else
  build=${OMR_TEST_RUN:-$root/build/tests/$name}
  objects=$root/build/objects/$top-$key
fi
mkdir -p "$build" "$objects"
mv "$lists.rtl" "$build/rtl.f"
mv "$lists.files" "$build/files.f"
rm -f "$lists"

# The stamp holds a hash of every source, so a shared build is redone
# whenever a file changes.
sources=$( (grep -v '^[+-]' "$build/rtl.f" "$build/files.f" -h
  grep -h '^+incdir+' "$build/rtl.f" "$build/files.f" |
  sed 's/^+incdir+//' | while read -r include; do ls "$include"/*.svh 2>/dev/null; done) | sort -u)
stamp=$( (echo "$key"; cat $sources) | sha1sum | cut -c1-40)
jobs=${OMR_BUILD_JOBS:-$(nproc)}
# Every build compiles the same Verilator runtime, so ccache, where installed,
# gives it to all builds but the first.
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi
rtl_list=$build/rtl.f
libs=""

build_start=$SECONDS

# CORE LIBRARY
if [ -f "$dir/core_library" ]; then
  depth=$(echo "$vflags" | grep -oP -- '-GBUFFER_DEPTH=\K[0-9]+' || echo 8)
  core_files='/(omr_pixel_region|omr_core_config|omr_core_readout|omr_core|omr_column_stage)\.sv$'
  grep -E -- "$core_files|^\+incdir|/pkg/|/wrap/" "$build/rtl.f" >"$build/core.f"
  grep -v -E -- "$core_files" "$build/rtl.f" >"$build/parent.f"
  # The files are hashed in sorted order, so a test that lists the core
  # files in another order still shares the library of its depth.
  # A mutant outside the core thus reuses the library of the unchanged RTL.
  core_headers=$(sed -n 's/^+incdir+//p' "$build/core.f" | while read -r include; do
    ls "$include"/*.svh 2>/dev/null; done)
  core_key=$( (cat $(grep -v '^+' "$build/core.f" | sort) $core_headers
    echo "$depth $library_flags") | sha1sum | cut -c1-16)
  core_objects=$root/build/objects/omr_core-$core_key
  mkdir -p "$core_objects"
  (
    flock 8
    if [ ! -f "$core_objects/libomr_core.a" ]; then
      verilator --cc --build --lib-create omr_core --top-module omr_core -GBUFFER_DEPTH="$depth" \
        $library_flags -j "$jobs" --Mdir "$core_objects" -f "$build/core.f" \
        >"$build/core_build.log" 2>&1 || {
        tail -n 40 "$build/core_build.log"
        rm -f "$core_objects/libomr_core.a"
        echo "BUILD FAILED: $name (core library)"
        exit 2
      }
    fi
  ) 8>"$core_objects.lock" || exit 2
  echo "$core_objects/omr_core.sv" >>"$build/parent.f"
  rtl_list=$build/parent.f
  libs="$core_objects/libomr_core.a -Wno-PINNOTFOUND"
  key=$(echo "$key $core_key" | sha1sum | cut -c1-16)
  [ -z "${OMR_TEST_BUILD:-}" ] && objects=$root/build/objects/$top-$key && mkdir -p "$objects"
fi

(
  flock 9
  if [ "$(cat "$objects/stamp" 2>/dev/null)" != "$stamp" ]; then
    rm -f "$objects/stamp" "$objects/seconds"
    start=$SECONDS
    verilator --binary $common_flags \
      -j "$jobs" --Mdir "$objects" --top-module "$top" \
      -f "$rtl_list" -f "$build/files.f" $vflags $libs >"$build/build.log" 2>&1 || {
      tail -n 40 "$build/build.log"
      echo "BUILD FAILED: $name"
      exit 2
    }
    echo "$stamp" >"$objects/stamp"
    echo $((SECONDS - start)) >"$objects/seconds"
  fi
) 9>"$objects.lock" || exit 2
[ -f "$objects/seconds" ] && echo "seconds of the build itself: $(cat "$objects/seconds")"

# The cycle watchdog of the testbench ends a hung test. The wall-clock limit
# only stops a crashed simulator, and a test folder may raise it in wall_limit.
# OMR_WALL_LIMIT may lower it, as the mutant runs do.
wall_limit=1200
[ -f "$dir/wall_limit" ] && wall_limit=$(cat "$dir/wall_limit")
[ -n "${OMR_WALL_LIMIT:-}" ] && [ "$OMR_WALL_LIMIT" -lt "$wall_limit" ] && wall_limit=$OMR_WALL_LIMIT
# The build time includes any wait for a test that shares the build.
build_seconds=$((SECONDS - build_start))
cd "$build"
rm -f coverage.dat
run_start=$SECONDS
timeout "$wall_limit" "$objects/V$top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  $run_flags $args 2>&1 | tee "$build/run.log"
status=${PIPESTATUS[0]}
echo "seconds: build $build_seconds, run $((SECONDS - run_start))"
if [ "$status" -ne 0 ] || grep -q -E "^(%Error|%Fatal)|FAIL|Assertion failed" "$build/run.log" ||
  ! grep -q "^TEST PASSED" "$build/run.log"; then
  echo "TEST FAILED: $name"
  exit 1
fi
echo "TEST OK: $name"
