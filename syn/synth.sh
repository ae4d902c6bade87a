#!/usr/bin/env bash
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${SYNTH_BUILD:-$root/build/synth}
units=${SYNTH_UNITS:-core periphery column broadcast hit_or}
export TMPDIR=/tmp
export NUM_CORES=3

# Eight engineers share the machine, so a run is held to 8 GB.
ulimit -v 8388608

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME does not hold the flow scripts"
  exit 1
fi
for tool in yosys sta; do
  if ! command -v $tool >/dev/null; then
    echo "synth: $tool not found"
    exit 1
  fi
done

mkdir -p "$build"
status=0

for unit in $units; do
  results=$build/results/asap7/omr_$unit/base
  netlist=$results/1_2_yosys.v

  # SYNTHESIS
  if ! timeout 10800 make -C "$FLOW_HOME" --no-print-directory \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build" \
    OMR_ROOT="$root" OMR_UNIT="$unit" "$netlist" >"$build/$unit.make.log" 2>&1; then
    tail -n 20 "$build/$unit.make.log"
    echo "synth $unit: FAILED (yosys)"
    status=1
    continue
  fi

  # TIMING
  # OpenSTA reads no parameters on an instance, and a black-boxed core keeps
  # them, so they are dropped from the copy that is timed.
  timed=$build/omr_$unit.v
  perl -0pe 's/\b(omr_core)\s*#\(.*?\)\s*(\S+\s*\()/$1 $2/gs' "$netlist" >"$timed"
  for corner in WC BC; do
    if ! OMR_NETLIST=$timed OMR_TOP=omr_$unit OMR_CORNER=$corner \
      OMR_CANONICAL=$results/1_1_yosys_canonicalize.rtlil \
      OMR_SDC=$root/syn/constraints.sdc OMR_REPORT=$build/${unit}_$corner \
      timeout 1800 sta -no_init -no_splash -exit "$root/syn/sta.tcl" \
      >"$build/${unit}_$corner.log" 2>&1; then
      tail -n 20 "$build/${unit}_$corner.log"
      echo "synth $unit $corner: FAILED (sta)"
      status=1
      continue
    fi
    if ! grep -q "^result omr_$unit setup" "$build/${unit}_$corner.log"; then
      echo "synth $unit $corner: FAILED (no slack in the timing log)"
      status=1
    fi
    grep '^result' "$build/${unit}_$corner.log" | sed "s/^result/synth $unit $corner:/"
  done
done

exit $status
