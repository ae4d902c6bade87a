#!/usr/bin/env bash
# Hierarchical layout with the scripts of the flow, one unit per run, bottom-up.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_PNR_BUILD=${PNR_BUILD:-$root/build/pnr}
export OMR_ROOT=$root
export TMPDIR=/tmp
export NUM_CORES=${PNR_CORES:-2}
jobs=${PNR_JOBS:-3}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not hold the flow scripts"
  exit 1
fi
mkdir -p "$OMR_PNR_BUILD"

flow() {
  make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$OMR_ROOT/syn/config.mk" \
    WORK_HOME="$OMR_PNR_BUILD" OMR_ROOT="$OMR_ROOT" OMR_PNR=1 "$@"
}

# harden UNIT TARGET: one run of the flow, its log beside the build
harden() {
  local unit=$1 target=$2
  echo "pnr $unit: started $(date +%T)"
  if flow OMR_UNIT="$unit" "$target" >"$OMR_PNR_BUILD/$unit.log" 2>&1 &&
    { [ "$target" != generate_abstract ] || flow OMR_UNIT="$unit" run \
      RUN_SCRIPT="$OMR_ROOT/syn/abstract.tcl" RUN_LOG_NAME_STEM=abstract \
      >>"$OMR_PNR_BUILD/$unit.log" 2>&1; }; then
    echo "pnr $unit: done $(date +%T)"
  else
    tail -n 20 "$OMR_PNR_BUILD/$unit.log"
    echo "pnr $unit: FAILED"
    return 1
  fi
}
export -f flow
export -f harden

# MACROS
# A detailed route of a few thousand cells peaks at 2 to 6 GB, so three run at
# once to stay clear of the memory of the machine.
printf '%s\n' pixel_region eoc_fifo merge_node trigger_manager global_regs event_builder \
  formatter lanes loss_sum | xargs -P "$jobs" -I {} bash -c 'harden {} generate_abstract'

# LEVELS THAT PLACE THEM
harden core generate_abstract && harden matrix finish &
matrix=$!
harden periphery finish
status=$?
wait $matrix || status=1

python3 "$root/scripts/pnr_report.py" "$OMR_PNR_BUILD" || status=1
exit $status
