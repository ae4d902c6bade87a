#!/usr/bin/env bash
# Run one gate-level bench against the netlists of make synth: dv/gate/run.sh NAME
# SYNTH_BUILD names the synthesis results and OMR_RTL_ROOT the RTL they were
# made from. gate_top builds its RTL parts and its small periphery from that RTL.
set -uo pipefail
name=${1:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
rtl=${OMR_RTL_ROOT:-$root/rtl}
build=${SYNTH_BUILD:-$root/build/synth}
results=$build/results/asap7
work=$build/gate/$name
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
jobs=2
export OMR_ROOT=$root

fail() {
  echo "gate $name: FAILED ($1)"
  exit 1
}

show_tail() {
  tail -n 20 "$1"
}

case $name in
  gate_reset | gate_upset | gate_top) ;;
  *) fail "unknown bench, expected gate_reset, gate_upset or gate_top" ;;
esac
[ -d "$cells" ] || fail "no ASAP7 cell models under FLOW_HOME"
mkdir -p "$work"
cell_models=$(ls "$cells"/asap7sc7p5t_*_RVT_*.v)

periphery=$results/omr_periphery/base/1_2_yosys.v
core=$results/omr_core/base/1_2_yosys.v

# Parameters a unit is synthesized with, as syn/config.mk sets them.
synth_params() {
  printf 'include %s\nprint:\n\t@echo $(VERILOG_TOP_PARAMS)\n' "$root/syn/config.mk" |
    make --no-print-directory -s -f - OMR_UNIT="$1" OMR_ROOT="$root" print
}

param() {
  echo "$2" | awk -v key="$1" '{ for (i = 1; i < NF; i++) if ($i == key) print $(i + 1) }'
}

case $name in

  # RESET FROM X
  gate_reset)
    [ -f "$periphery" ] || fail "no periphery netlist, run make synth first"
    if ! iverilog -g2012 -o "$work/tb.vvp" -s tb_gate_reset "$rtl/pkg/omr_pkg.sv" "$root/dv/gate/tb_gate_reset.sv" \
      "$root/dv/gate/fakeregfile_128x64.v" "$periphery" $cell_models "$cells/empty.v" >"$work/build.log" 2>&1; then
      show_tail "$work/build.log"
      fail "build"
    fi
    timeout 3600 vvp -n "$work/tb.vvp" >"$work/run.log" 2>&1
    grep -E "passed|failed|unknown|error" "$work/run.log" | tail -n 12
    grep -q "^gate_reset: 1 passed, 0 failed$" "$work/run.log" || fail "run"
    ;;

  # UPSETS UNDER TRAFFIC
  gate_upset)
    [ -f "$periphery" ] || fail "no periphery netlist, run make synth first"
    if ! python3 "$root/dv/gate/upset_sites.py" "$periphery" "$work/upset_sites.svh" >"$work/sites.log" 2>&1; then
      cat "$work/sites.log"
      fail "no upset sites in the netlist"
    fi
    cat "$work/sites.log"
    if ! iverilog -g2012 -I "$work" -o "$work/tb.vvp" -s tb_gate_upset "$rtl/pkg/omr_pkg.sv" \
      "$root/dv/gate/tb_gate_upset.sv" "$root/dv/gate/fakeregfile_128x64.v" "$periphery" $cell_models \
      "$cells/empty.v" >"$work/build.log" 2>&1; then
      show_tail "$work/build.log"
      fail "build"
    fi
    rm -f "$work/golden.trace"
    for run in golden upset; do
      flags=""
      [ "$run" = upset ] && flags=+inject
      timeout 14400 vvp -n "$work/tb.vvp" +trace="$work/golden.trace" $flags >"$work/$run.log" 2>&1
      grep -E "^gate_upset|^[0-9]+:" "$work/$run.log" | tail -n 12
      grep -q "^gate_upset $run: 1 passed, 0 failed$" "$work/$run.log" || fail "$run run"
    done
    ;;

  # TOP-LEVEL TESTS
  gate_top)
    [ -f "$periphery" ] || fail "no periphery netlist, run make synth first"
    [ -f "$core" ] || fail "no core netlist, run make synth first"
    core_params=$(synth_params core)
    periphery_params=$(synth_params periphery)
    depth=$(param BUFFER_DEPTH "$core_params")
    tags=$(param NUM_TAGS "$periphery_params")
    latency=$(param MAX_LATENCY "$periphery_params")
    [ -n "$depth" ] && [ -n "$tags" ] && [ -n "$latency" ] || fail "no parameters in syn/config.mk"
    rows=2
    cols=2
    top_params="-GCORE_ROWS=$rows -GCORE_COLS=$cols -GBUFFER_DEPTH=$depth -GNUM_TAGS=$tags -GMAX_LATENCY=$latency"
    vflags="--timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --x-assign unique --x-initial unique"
    gate_models="$(echo "$cell_models" | grep -v _SEQ_) $root/dv/gate/asap7_flops.v"

    # SMALL PERIPHERY
    # The periphery of make synth has 56 columns, and a chip of that width
    # does not fit a Verilator build in the memory we have. The same flow and
    # settings make a periphery of two columns, redone whenever the core
    # netlist is newer.
    variant=cols$cols
    small=$work/synth/results/asap7/omr_periphery/$variant/1_2_yosys.v
    small_params="CORE_ROWS $rows CORE_COLS $cols NUM_TAGS $tags MAX_LATENCY $latency"
    small_stamp="$small_params $rtl"
    if [ ! -f "$small" ] || [ "$small" -ot "$core" ] || [ "$(cat "$work/synth/params" 2>/dev/null)" != "$small_stamp" ]; then
      rm -rf "$work/synth"
      if ! (
        ulimit -v 4194304
        export TMPDIR=/tmp NUM_CORES=$jobs OMR_RTL_ROOT=$rtl
        timeout 10800 make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" \
          WORK_HOME="$work/synth" OMR_ROOT="$root" OMR_UNIT=periphery FLOW_VARIANT=$variant \
          VERILOG_TOP_PARAMS="$small_params" "$small"
      ) >"$work/synth.log" 2>&1; then
        show_tail "$work/synth.log"
        rm -f "$small"
        fail "synthesis of the two-column periphery"
      fi
      echo "$small_stamp" >"$work/synth/params"
    fi

    # The small periphery comes from the RTL named here and the core from
    # make synth, so a core from other RTL shows in the broadcast width.
    port_width() {
      local msb
      msb=$(grep -m 1 -E "^\s*$1 \[[0-9]+:0\] $2;" "$3" | sed -E 's/.*\[([0-9]+):0\].*/\1/')
      [ -n "$msb" ] && echo $((msb + 1))
    }
    periphery_bcast=$(port_width output bcast_o "$small")
    core_bcast=$(port_width input bcast_i "$core")
    if [ -z "$core_bcast" ] || [ "$periphery_bcast" != "$core_bcast" ]; then
      fail "core netlist broadcast of ${core_bcast:-no} bits against ${periphery_bcast:-no} from the RTL"
    fi

    # CORE LIBRARY
    # One library for every core instance, as the RTL top-level tests do.
    library=$work/core
    library_stamp=$( (sha1sum "$core" $gate_models; echo "$vflags") | sha1sum | cut -c1-40)
    if [ "$(cat "$library/stamp" 2>/dev/null)" != "$library_stamp" ]; then
      rm -rf "$library"
      mkdir -p "$library"
      if ! verilator --cc --build --lib-create omr_core --top-module omr_core $vflags -j $jobs --Mdir "$library" \
        "$core" $gate_models >"$work/core_build.log" 2>&1; then
        show_tail "$work/core_build.log"
        fail "core library build"
      fi
      echo "$library_stamp" >"$library/stamp"
    fi

    # BENCH
    # Everything but the periphery and the core is RTL.
    core_files='/(omr_pixel_region|omr_core_config|omr_core_readout|omr_core|omr_column_stage)\.sv$'
    OMR_RTL_ROOT=$rtl "$root/scripts/flatten_list.sh" "$root/rtl/omr_top.f" |
      grep -v -E -- "$core_files|/periph/|/omr_periphery\.sv$" >"$work/rtl.f"
    bench_files="$root/dv/top/omr_tb_pkg.sv $root/dv/gate/tb_gate_top.sv"
    sources=$(
      grep -v '^+' "$work/rtl.f"
      echo "$small $bench_files $gate_models $root/dv/gate/fakeregfile_128x64.v"
      ls "$root"/dv/top/*.svh "$root"/dv/top/tests/*.svh
    )
    stamp=$( (cat $sources; echo "$vflags $top_params $library_stamp") | sha1sum | cut -c1-40)
    if [ "$(cat "$work/obj/stamp" 2>/dev/null)" != "$stamp" ]; then
      rm -rf "$work/obj"
      if ! verilator --binary $vflags -Wno-PINNOTFOUND -j $jobs --Mdir "$work/obj" --top-module tb_gate_top \
        $top_params -f "$work/rtl.f" "$small" $gate_models "$root/dv/gate/fakeregfile_128x64.v" \
        "$library/omr_core.sv" "$library/libomr_core.a" +incdir+"$root/dv/top" +incdir+"$root/dv/top/tests" \
        $bench_files >"$work/build.log" 2>&1; then
        show_tail "$work/build.log"
        fail "build"
      fi
      echo "$stamp" >"$work/obj/stamp"
    fi

    # RUNS
    # main covers the data path and regs the register path. The reset test is
    # left out, because a 2 x 2 chip never keeps every part busy for it.
    cd "$work"
    failed=""
    for test in "main +max_clocks=20000 +triggers=30 +density=0.005" "regs +max_clocks=60000"; do
      set -- $test
      log=$work/$1.log
      timeout 3600 "$work/obj/Vtb_gate_top" +verilator+rand+reset+2 +verilator+seed+1 +test="$@" >"$log" 2>&1
      status=$?
      grep -E "^(gate-level test|TEST)|FAIL|%Error|%Fatal|Assertion failed" "$log" | head -n 12
      if [ $status -ne 0 ] || grep -q -E "^(%Error|%Fatal)|FAIL|Assertion failed" "$log" ||
        ! grep -q "^TEST PASSED" "$log"; then
        failed="$failed $1"
      fi
    done
    [ -z "$failed" ] || fail "test$failed"
    ;;
esac

echo "gate $name: passed"
