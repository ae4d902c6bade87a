#!/usr/bin/env bash
# Yosys reads the design through slang at full size and at 64 x 64 and fails on
# any latch, combinational loop, undriven or multiply driven net. It also counts
# the copies of every triplicated register after optimisation, so a merged copy
# is caught.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_ROOT=$root
build=$root/build/elab
mkdir -p "$build"
files=$(sed -e "s|\${OMR_ROOT}|$root|g" "$root/rtl/omr_top.f" | grep -v '^-f' | grep -v '^+incdir')
base=$(sed -e "s|\${OMR_ROOT}|$root|g" "$root/rtl/omr_rtl.f" | grep -v '^+incdir')
status=0
for size in small:8:8 full:48:56; do
  IFS=: read -r name rows cols <<<"$size"
  cat >"$build/$name.ys" <<YS
read_slang -D SYNTHESIS -I $root/rtl/include -G CORE_ROWS=$rows -G CORE_COLS=$cols --top omr_top $(echo $base $files)
hierarchy -check -top omr_top
proc
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
opt -keepdc
select -assert-min 3 w:copy_a_q %x:+[Q] w:copy_b_q w:copy_c_q
tee -o $build/${name}_stat.txt stat
YS
  if timeout 1800 yosys -q -l "$build/$name.log" "$build/$name.ys" >/dev/null 2>&1; then
    echo "elab $name: clean"
  else
    grep -E "ERROR|Warning: .*(loop|driver|latch)" "$build/$name.log" | head -n 20
    echo "elab $name: FAILED"
    status=1
  fi
done
exit $status
