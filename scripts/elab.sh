#!/usr/bin/env bash
# Yosys reads the design through slang, one level of the hierarchy at a time
# with the level below as a black box, at full size and at 64 x 64. Each read
# fails on a latch, a combinational loop, an undriven or a multiply driven net.
# A last read keeps the periphery's hierarchy, optimises it flat and checks that
# every triplicated register still has its three copies, and the units with
# register stations are synthesised flat to check that no two stations share a
# flop.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/elab
mkdir -p "$build"
files=$("$root/scripts/flatten_list.sh" "$root/rtl/omr_top.f" | grep -v '^+incdir' | tr '\n' ' ')
read_slang="read_slang -D SYNTHESIS -I $root/rtl/include"
status=0

# black_boxes MODULE...: the read_slang options that black-box the modules
black_boxes() {
  local box
  for box in "$@"; do
    printf ' --blackboxed-module %s' "$box"
  done
}

elab() {
  local name=$1 top=$2 params=$3 boxes=$4
  cat >"$build/$name.ys" <<YS
$read_slang $params $(black_boxes $boxes) --top $top $files
hierarchy -check -top $top
proc
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
tee -o $build/${name}_stat.txt stat
YS
  if timeout 1200 yosys -q -l "$build/$name.log" "$build/$name.ys" >/dev/null 2>&1; then
    echo "elab $name: clean"
  else
    grep -E "ERROR|Warning" "$build/$name.log" | head -n 20
    echo "elab $name: FAILED"
    status=1
  fi
}

# The matrix and top levels carry the per-pixel configuration port, 1.7 million
# bits at full size, which takes Yosys over 7 GB and ten minutes to read. Those
# two levels are read at 64 x 64 only, and slang checks them at full size.
full="-G CORE_ROWS=48 -G CORE_COLS=56"
small="-G CORE_ROWS=8 -G CORE_COLS=8"
elab core omr_core "" ""
elab full_column omr_column "-G CORE_ROWS=48" "omr_core"
elab full_periphery omr_periphery "$full" ""
elab small_column omr_column "-G CORE_ROWS=8" "omr_core"
elab small_periphery omr_periphery "$small" ""
elab small_matrix omr_matrix "$small" "omr_column"
elab small_top omr_top "$small" "omr_periphery omr_matrix"

# TRIPLICATION SURVIVES OPTIMISATION
cat >"$build/tmr.ys" <<YS
$read_slang --keep-hierarchy -G CORE_COLS=8 --top omr_periphery $files
hierarchy -check -top omr_periphery
proc
tee -q -o $build/tmr_regs.txt select -count t:omr_tmr_reg*
flatten
opt -full
tee -q -o $build/tmr_copies.txt select -count t:omr_tmr_copy*
YS
if timeout 1200 yosys -q -l "$build/tmr.log" "$build/tmr.ys" >/dev/null 2>&1; then
  regs=$(grep -oP '\d+(?= objects)' "$build/tmr_regs.txt")
  copies=$(grep -oP '\d+(?= objects)' "$build/tmr_copies.txt")
  if [ -n "$regs" ] && [ "$regs" -gt 0 ] && [ "$copies" = "$((3 * regs))" ]; then
    echo "elab triplication: $regs registers, $copies copies kept"
  else
    echo "elab triplication: FAILED ($regs registers, $copies copies)"
    status=1
  fi
else
  echo "elab triplication: FAILED (yosys)"
  status=1
fi

# STATIONS KEEP THEIR OWN FLOPS
# A unit is read and synthesised flat as the layout flow does it. Each flop bit
# under a station instance, counted by its names before optimisation, must then
# come out as a flop of its own or as a constant or unused bit. Two stations
# whose registers synthesis merged show one flop behind both their names.
stations() {
  local name=$1 top=$2 params=$3 kind=$4 boxes=${5:-}
  cat >"$build/stations_$name.ys" <<YS
$read_slang -D OMR_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions $params $(black_boxes $boxes) --top $top $files
hierarchy -check -top $top
setattr -unset init
opt_clean -purge
proc
write_json $build/stations_${name}_rtl.json
synth -flatten -top $top -run :fine
synth -top $top -run fine:
write_json $build/stations_${name}_synth.json
YS
  if timeout 600 yosys -q -l "$build/stations_$name.log" "$build/stations_$name.ys" >/dev/null 2>&1; then
    if python3 "$root/scripts/elab_stations.py" "$name" "$build/stations_${name}_rtl.json" \
      "$build/stations_${name}_synth.json" "$top" "$kind" >"$build/stations_$name.txt" 2>&1; then
      cat "$build/stations_$name.txt"
    else
      tail -n 6 "$build/stations_$name.txt"
      grep -q "^elab stations $name: FAILED" "$build/stations_$name.txt" ||
        echo "elab stations $name: FAILED (count)"
      status=1
    fi
  else
    echo "elab stations $name: FAILED (yosys)"
    status=1
  fi
}

# The strip and the edge spine at full size, the matrix with its columns as
# make synth takes it, the column as make pnr lays it out, and the full-height
# column.
stations strip_56 omr_strip "-G CORE_COLS=56" omr_strip_station
stations broadcast_56 omr_broadcast "-G CORE_COLS=56 -G SPAN=14 -G LATENCY=2" omr_bcast_reg
stations matrix_8x8 omr_matrix "$small" omr_bcast_reg,omr_reset_sync omr_core
stations column_8 omr_column "-G CORE_ROWS=8 -G SPAN=2" omr_bcast_reg omr_core
stations column_48 omr_column "-G CORE_ROWS=48 -G SPAN=14" omr_bcast_reg omr_core
exit $status
