#!/usr/bin/env bash
# Hierarchical layout: scripts of the flow, one unit per run, bottom-up.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=${PNR_BUILD:-$root/build/pnr}
export TMPDIR=/tmp
export NUM_CORES=${PNR_CORES:-4}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not hold the flow scripts"
  exit 1
fi
mkdir -p "$build"

# harden UNIT TARGET: one run of the flow, its log beside the build
harden() {
  local unit=$1 target=$2
  echo "pnr $unit: started $(date +%T)"
  if make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$build" OMR_ROOT="$root" OMR_UNIT="$unit" OMR_PNR=1 "$target" \
    >"$build/$unit.log" 2>&1; then
    echo "pnr $unit: done $(date +%T)"
  else
    tail -n 20 "$build/$unit.log"
    echo "pnr $unit: FAILED"
    return 1
  fi
}

# MACROS, THEN THE LEVELS THAT PLACE THEM
# The matrix waits for the core, and the periphery for its three macros.
(harden pixel_region generate_abstract && harden core generate_abstract &&
  harden matrix finish) &
matrix=$!
(harden eoc_fifo generate_abstract & a=$!
  harden merge_node generate_abstract & b=$!
  harden trigger_manager generate_abstract & c=$!
  wait $a && wait $b && wait $c && harden periphery finish) &
periphery=$!
status=0
wait $matrix || status=1
wait $periphery || status=1

python3 "$root/scripts/pnr_report.py" "$build" || status=1
exit $status
