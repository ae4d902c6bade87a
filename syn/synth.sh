#!/usr/bin/env bash
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${SYNTH_BUILD:-$root/build/synth}
units=${SYNTH_UNITS:-core matrix periphery column broadcast hit_or}
# The levels that meet their neighbours only by budget or by abutment must have
# no combinational path from an input port to an output port.
port_units="core matrix periphery"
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
  # The matrix is taken at 8 x 8 cores with omr_core black-boxed, as for its
  # layout. Synthesis reads no file of the core's layout, so OMR_HOME_core
  # only has to be set. The core's own check covers the black box, because a
  # port-to-port path of the matrix that enters a core must leave it by a path
  # from a core input to a core output.
  if ! timeout 10800 make -C "$FLOW_HOME" --no-print-directory \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$build" OMR_HOME_core="$build" \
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
  check=0
  if grep -qw "$unit" <<<"$port_units"; then
    check=1
  fi
  for corner in WC BC; do
    if ! OMR_NETLIST=$timed OMR_TOP=omr_$unit OMR_CORNER=$corner OMR_PORT_CHECK=$check \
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

  # PORT-TO-PORT PATHS
  # sta.tcl searches the WC netlist only, since the paths do not depend on the
  # corner. A log without the verdict fails like one that lists a path.
  if [ $check = 1 ]; then
    grep '^ports ' "$build/${unit}_WC.log" | sed "s/^ports/ports $unit:/"
    if ! grep -qx 'ports no input-to-output path' "$build/${unit}_WC.log"; then
      echo "synth $unit: FAILED (input-to-output path, or no port check)"
      status=1
    fi
  fi
done

exit $status
