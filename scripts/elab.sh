#!/usr/bin/env bash
# Yosys reads the design through slang, one level of the hierarchy at a time
# with the level below as a black box, at full size and at 64 x 64. Each read
# fails on a latch, a combinational loop, an undriven or a multiply driven net.
# A last read keeps the periphery's hierarchy, optimises it flat and checks that
# every triplicated register still has its three copies.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/elab
mkdir -p "$build"
files=$("$root/scripts/flatten_list.sh" "$root/rtl/omr_top.f" | grep -v '^+incdir' | tr '\n' ' ')
read_slang="read_slang -D SYNTHESIS -I $root/rtl/include"
status=0

elab() {
  local name=$1 top=$2 params=$3 boxes=$4
  local box_args=""
  for box in $boxes; do
    box_args="$box_args --blackboxed-module $box"
  done
  cat >"$build/$name.ys" <<YS
$read_slang $params $box_args --top $top $files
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
exit $status
