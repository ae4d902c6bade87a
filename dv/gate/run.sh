#!/usr/bin/env bash
# Run one gate-level bench against the synthesized periphery: dv/gate/run.sh NAME
set -uo pipefail
name=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${SYNTH_BUILD:-$root/build/synth}
netlist=$build/results/asap7/omr_periphery/base/1_2_yosys.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$build/gate"

if [ ! -f "$netlist" ]; then
  echo "gate $name: FAILED (no periphery netlist, run make synth first)"
  exit 1
fi

if ! iverilog -g2012 -o "$build/gate/$name.vvp" -s "tb_$name" \
  "$root/rtl/pkg/omr_pkg.sv" "$root/dv/gate/tb_$name.sv" "$root/dv/gate/fakeregfile_128x64.v" \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" >"$build/gate/$name.build.log" 2>&1; then
  tail -n 20 "$build/gate/$name.build.log"
  echo "gate $name: FAILED (build)"
  exit 1
fi

timeout 3600 vvp -n "$build/gate/$name.vvp" >"$build/gate/$name.log" 2>&1
grep -E "passed|failed|unknown|error" "$build/gate/$name.log" | tail -n 12
if grep -q "^$name: 1 passed, 0 failed$" "$build/gate/$name.log"; then
  exit 0
fi
echo "gate $name: FAILED"
exit 1
