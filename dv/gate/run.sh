#!/usr/bin/env bash
# Run one gate-level bench: dv/gate/run.sh NAME
# GATE_NETLISTS=synth (the default) takes the netlists of make synth from
# SYNTH_BUILD, with OMR_RTL_ROOT naming the RTL they were made from.
# GATE_NETLISTS=pnr takes the routed netlists of make pnr from the runs in
# PNR_CACHE whose keys match this checkout, each unit with the netlists of the
# macros it places. The RTL parts of gate_top and gate_chip and the small
# periphery of gate_top are built from the same RTL.
set -uo pipefail
name=${1:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
rtl=${OMR_RTL_ROOT:-$root/rtl}
netlists=${GATE_NETLISTS:-synth}
case $netlists in
  synth)
    build=${SYNTH_BUILD:-$root/build/synth}
    stage=1_2_yosys.v
    ;;
  pnr)
    cache=$(python3 "$root/scripts/pnr_key.py" --cache) || exit 1
    stage=6_final.v
    ;;
  *)
    echo "gate $name: FAILED (GATE_NETLISTS must be synth or pnr)"
    exit 1
    ;;
esac
results=${build:-}/results/asap7
gate_build=${GATE_BUILD:-$root/build/gate}/$netlists
work=$gate_build/$name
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

# LIMITS
# Every step of gate_top and gate_chip runs under limited, which holds the
# step to memory_gb resident in all and each of its processes to as much
# virtual memory, and the bench to minutes. The step runs in a session of its
# own, so that the resident memory of the compiler runs under Verilator is
# counted and a step over the limit can be stopped as a whole.
limited() {
  local log=$1 left pid resident
  shift
  left=$((deadline - SECONDS))
  [ $left -gt 0 ] || left=1
  (
    ulimit -v $((memory_gb * 1048576))
    exec setsid timeout "$left" "$@"
  ) >"$log" 2>&1 &
  pid=$!
  peak_kb=0
  over=""
  while kill -0 $pid 2>/dev/null; do
    resident=$(ps -o rss= -s $pid | awk '{ total += $1 } END { print total + 0 }')
    [ "$resident" -gt $peak_kb ] && peak_kb=$resident
    if [ "$resident" -gt $((memory_gb * 1048576)) ] && [ -z "$over" ]; then
      over=1
      kill -TERM $pid
    fi
    sleep 2
  done
  wait $pid
}

# Reason for a step that failed under limited, from its status and log.
limit_reason() {
  local step=$1 log=$2 status=$3 peak
  peak=$(awk -v kb="$peak_kb" 'BEGIN { printf ", %.1f GB resident at the highest sample", kb / 1048576 }')
  if [ "$status" -eq 124 ]; then
    echo "$step stopped at the limit of $minutes minutes$peak"
  elif [ -n "$over" ] || grep -q -i -E "bad_alloc|out of memory|memory exhausted|cannot allocate memory" "$log"; then
    echo "$step needed more than the limit of $memory_gb GB$peak"
  else
    echo "$step$peak"
  fi
}

case $name in
  gate_reset | gate_upset | gate_top | gate_chip) ;;
  *) fail "unknown bench, expected gate_reset, gate_upset, gate_top or gate_chip" ;;
esac

# The layout netlists are flat, so the copy modules that name the triplicated
# registers are gone.
if [ "$name" = gate_upset ] && [ "$netlists" != synth ]; then
  fail "upset sites are found in the netlists of make synth only"
fi
[ -d "$cells" ] || fail "no ASAP7 cell models under FLOW_HOME"
mkdir -p "$work"
cell_models=$(ls "$cells"/asap7sc7p5t_*_RVT_*.v)

# The layout key hashes the RTL of this checkout, so no other RTL can go with
# the routed netlists.
if [ "$netlists" = pnr ] && [ "$(realpath -m "$rtl")" != "$(realpath -m "$root/rtl")" ]; then
  fail "OMR_RTL_ROOT names other RTL than the checkout that keys the layout runs"
fi

# Settings of a unit, as syn/config.mk makes them for make synth.
synth_params() {
  printf 'include %s\nprint:\n\t@echo $(VERILOG_TOP_PARAMS)\n' "$root/syn/config.mk" |
    make --no-print-directory -s -f - OMR_UNIT="$1" OMR_ROOT="$root" print
}

param() {
  echo "$2" | awk -v key="$1" '{ for (i = 1; i < NF; i++) if ($i == key) print $(i + 1) }'
}

# Netlists of one unit into unit_files, its own first. A layout netlist
# instantiates its macros by module name, so the routed netlist of every macro
# named in the unit's layout key comes along, and so on down.
unit_netlists() {
  local queue unit key home file list
  unit_files=""
  if [ "$netlists" = synth ]; then
    file=$results/omr_$1/base/$stage
    if [ ! -f "$file" ]; then
      missing="no omr_$1 netlist $stage, run make synth first"
      return 1
    fi
    unit_files=$file
    return 0
  fi

  if ! key=$(python3 "$root/scripts/pnr_key.py" "$1" 2>"$work/key.log"); then
    missing="no layout key for omr_$1: $(tail -n 1 "$work/key.log")"
    return 1
  fi
  queue=("$1 $key")
  while [ ${#queue[@]} -gt 0 ]; do
    set -- ${queue[0]}
    unit=$1
    key=$2
    queue=("${queue[@]:1}")
    case $unit_files in *"/omr_$unit/$key/"*) continue ;; esac
    home=$cache/omr_$unit/$key
    file=$home/results/asap7/omr_$unit/base/$stage
    if [ ! -d "$home" ]; then
      missing="omr_$unit has no layout run with key $key in $cache, run make pnr first"
      return 1
    elif [ ! -f "$home/finished" ]; then
      missing="layout run $key of omr_$unit has not finished"
      return 1
    elif [ ! -f "$file" ]; then
      missing="finished layout run $key of omr_$unit holds no $stage"
      return 1
    fi
    if ! list=$(python3 "$root/scripts/pnr_key.py" --list "$unit" 2>"$work/key.log"); then
      missing="no layout key for omr_$unit: $(tail -n 1 "$work/key.log")"
      return 1
    fi
    echo "gate $name: omr_$unit from layout run $key"
    unit_files="$unit_files $file"
    while read -r unit key; do
      queue+=("$unit $key")
    done < <(echo "$list" | awk '$1 == "macro" { print $2, $3 }')
  done
  unit_files=${unit_files# }
  return 0
}

# Cells that the netlists in $1 use and neither they nor the models in $2
# define.
unmodelled_cells() {
  comm -23 <(
    cat $1 | awk '/^[ \t]*(\\[^ \t]+|[A-Za-z_][A-Za-z0-9_$]*)[ \t]+(#|(\\[^ \t]+|[A-Za-z_][A-Za-z0-9_$]*)[ \t]*\()/ { print $1 }' |
      grep -v -x -E 'module|macromodule|input|output|inout|wire|reg|assign|supply0|supply1' | sort -u
  ) <(
    cat $1 $2 | grep -oE '^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)' | awk '{ print $2 }' | sort -u
  ) | tr '\n' ' '
}

# gate_reset takes each unit it finds and fails for the other afterwards.
periphery_files=""
core_files=""
periphery_missing=""
core_missing=""
if [ "$name" != gate_top ]; then
  if unit_netlists periphery; then
    periphery_files=${unit_files# }
    periphery=${periphery_files%% *}
  elif [ "$name" != gate_reset ]; then
    fail "$missing"
  else
    periphery_missing=$missing
    echo "gate_reset periphery: $missing"
  fi
fi
if [ "$name" != gate_upset ]; then
  if unit_netlists core; then
    core_files=${unit_files# }
    core=${core_files%% *}
  elif [ "$name" != gate_reset ]; then
    fail "$missing"
  else
    core_missing=$missing
    echo "gate_reset core: $missing"
  fi
fi

case $name in

  # RESET FROM X
  gate_reset)
    failed=""
    for unit in core periphery; do
      bench=tb_gate_reset
      files=$periphery_files
      reason=$periphery_missing
      if [ $unit = core ]; then
        bench=tb_gate_reset_core
        files=$core_files
        reason=$core_missing
      fi
      if [ -z "$files" ]; then
        failed="$failed, $unit not run: $reason"
        continue
      fi
      unmodelled=$(unmodelled_cells "$files" "$cell_models $cells/empty.v $root/dv/gate/fakeregfile_128x64.v")
      if [ -n "$unmodelled" ]; then
        echo "gate_reset $unit: no model for ${unmodelled% }"
        failed="$failed, $unit cell models"
        continue
      fi
      if ! iverilog -g2012 -I "$root/dv/gate" -o "$work/$unit.vvp" -s $bench "$rtl/pkg/omr_pkg.sv" \
        "$root/dv/gate/$bench.sv" \
        "$root/dv/gate/fakeregfile_128x64.v" $files $cell_models "$cells/empty.v" >"$work/${unit}_build.log" 2>&1; then
        show_tail "$work/${unit}_build.log"
        failed="$failed, $unit build"
        continue
      fi
      timeout 3600 vvp -n "$work/$unit.vvp" >"$work/$unit.log" 2>&1
      status=$?
      grep -E "passed|failed|unknown|error" "$work/$unit.log" | tail -n 12
      if [ $status -eq 124 ]; then
        failed="$failed, $unit run stopped at the limit of 60 minutes"
      elif ! grep -q "^gate_reset $unit: 1 passed, 0 failed$" "$work/$unit.log"; then
        failed="$failed, $unit run"
      fi
    done
    [ -z "$failed" ] || fail "${failed#, }"
    ;;

  # UPSETS UNDER TRAFFIC
  gate_upset)
    canonical=$(dirname "$periphery")/1_1_yosys_canonicalize.rtlil
    [ -f "$canonical" ] || fail "no $(basename "$canonical") beside the periphery netlist, run make synth first"
    if ! python3 "$root/dv/gate/upset_sites.py" "$periphery" "$canonical" "$work/upset_sites.svh" >"$work/sites.log" 2>&1; then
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
  # gate_top puts the core netlist into a 2 x 2 chip with a periphery of two
  # columns, gate_chip both netlists into a chip of one core row (GATE_ROWS)
  # and the full periphery width.
  gate_top | gate_chip)
    core_params=$(synth_params core)
    periphery_params=$(synth_params periphery)
    depth=$(param BUFFER_DEPTH "$core_params")
    tags=$(param NUM_TAGS "$periphery_params")
    latency=$(param MAX_LATENCY "$periphery_params")
    [ -n "$depth" ] && [ -n "$tags" ] && [ -n "$latency" ] || fail "no parameters in syn/config.mk"
    memory_gb=${GATE_TOP_GB:-16}
    minutes=${GATE_TOP_MINUTES:-240}
    if [ $name = gate_chip ]; then
      memory_gb=${GATE_CHIP_GB:-8}
      minutes=${GATE_CHIP_MINUTES:-30}
    fi
    deadline=$((SECONDS + minutes * 60))
    vflags="--timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --x-assign unique --x-initial unique"
    gate_models="$(echo "$cell_models" | grep -v _SEQ_) $cells/empty.v $root/dv/gate/asap7_flops.v"
    if [ $name = gate_top ]; then
      rows=2
      cols=2
      tests=("main +max_clocks=200000 +triggers=400 +density=0.00094" "regs +max_clocks=60000")
    else
      rows=${GATE_ROWS:-1}
      cols=$(param CORE_COLS "$periphery_params")
      [ -n "$cols" ] || fail "no parameters in syn/config.mk"
      tests=("main +max_clocks=30000 +triggers=30 +density=0.00094")
    fi
    top_params="-GCORE_ROWS=$rows -GCORE_COLS=$cols -GBUFFER_DEPTH=$depth -GNUM_TAGS=$tags -GMAX_LATENCY=$latency"

    # The 56-column chip comes to about 270 MB of C++. Verilator would join
    # it into one source file per build job, so every file is compiled on its
    # own, at -O1 as the RTL tests do, to keep each compiler run small.
    bench_flags=""
    [ $name = gate_chip ] && bench_flags="--output-groups 0 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1"

    # SMALL PERIPHERY
    # Both periphery netlists have 56 columns. The flow of make synth with its
    # settings makes one of two columns for the 2 x 2 chip, redone whenever
    # the RTL or the settings change.
    if [ $name = gate_top ]; then
      variant=cols$cols
      small=$work/synth/results/asap7/omr_periphery/$variant/1_2_yosys.v
      small_params="CORE_ROWS $rows CORE_COLS $cols NUM_TAGS $tags MAX_LATENCY $latency"
      small_stamp=$( (
        echo "$small_params"
        cat $(OMR_RTL_ROOT=$rtl "$root/scripts/flatten_list.sh" "$root/rtl/omr_top.f" | grep -v '^+') \
          "$rtl"/include/*.svh "$root"/syn/config.mk "$root"/syn/keep_units.tcl
      ) | sha1sum | cut -c1-40)
      if [ ! -f "$small" ] || [ "$(cat "$work/synth/stamp" 2>/dev/null)" != "$small_stamp" ]; then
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
        echo "$small_stamp" >"$work/synth/stamp"
      fi
      periphery=$small
      periphery_files=$small
    fi

    # CELL MODELS
    unmodelled=$(unmodelled_cells "$core_files $periphery_files" "$gate_models $root/dv/gate/fakeregfile_128x64.v")
    [ -z "$unmodelled" ] || fail "no Verilator model for ${unmodelled% }"

    # The small periphery comes from the RTL named here and the core from
    # make synth or make pnr, so a core from other RTL shows in the broadcast
    # width.
    port_width() {
      local msb
      msb=$(grep -m 1 -E "^\s*$1 \[[0-9]+:0\] $2;" "$3" | sed -E 's/.*\[([0-9]+):0\].*/\1/')
      [ -n "$msb" ] && echo $((msb + 1))
    }
    periphery_bcast=$(port_width output bcast_o "$periphery")
    core_bcast=$(port_width input bcast_i "$core")
    if [ -z "$core_bcast" ] || [ "$periphery_bcast" != "$core_bcast" ]; then
      fail "core netlist broadcast of ${core_bcast:-no} bits against ${periphery_bcast:-no} from the periphery"
    fi

    # CORE LIBRARY
    # One library for every core instance, as the RTL top-level tests do,
    # shared by both benches.
    library=$gate_build/core_library
    library_stamp=$( (cat $core_files $gate_models | sha1sum; echo "$vflags") | sha1sum | cut -c1-40)
    if [ "$(cat "$library/stamp" 2>/dev/null)" != "$library_stamp" ]; then
      rm -rf "$library"
      mkdir -p "$library"
      limited "$work/core_build.log" verilator --cc --build --lib-create omr_core --top-module omr_core $vflags \
        -j $jobs --Mdir "$library" $core_files $gate_models
      status=$?
      if [ $status -ne 0 ]; then
        show_tail "$work/core_build.log"
        fail "$(limit_reason "core library build" "$work/core_build.log" $status)"
      fi
      echo "$library_stamp" >"$library/stamp"
    fi

    # BENCH
    # Everything but the periphery and the core is RTL.
    core_rtl='/(omr_pixel_region|omr_core_config|omr_core_readout|omr_core|omr_column_stage)\.sv$'
    OMR_RTL_ROOT=$rtl "$root/scripts/flatten_list.sh" "$root/rtl/omr_top.f" |
      grep -v -E -- "$core_rtl|/periph/|/omr_periphery\.sv$" >"$work/rtl.f"
    bench_files="$root/dv/top/omr_tb_pkg.sv $root/dv/gate/tb_gate_top.sv"
    sources=$(
      grep -v '^+' "$work/rtl.f"
      echo "$periphery_files $bench_files $gate_models $root/dv/gate/fakeregfile_128x64.v"
      ls "$root"/dv/top/*.svh "$root"/dv/top/tests/*.svh
    )
    stamp=$( (cat $sources | sha1sum; echo "$vflags $bench_flags $top_params $library_stamp") | sha1sum | cut -c1-40)
    if [ "$(cat "$work/obj/stamp" 2>/dev/null)" != "$stamp" ]; then
      rm -rf "$work/obj"
      limited "$work/build.log" verilator --binary $vflags $bench_flags -Wno-PINNOTFOUND -j $jobs --Mdir "$work/obj" \
        --top-module tb_gate_top $top_params -f "$work/rtl.f" $periphery_files $gate_models \
        "$root/dv/gate/fakeregfile_128x64.v" "$library/omr_core.sv" "$library/libomr_core.a" \
        +incdir+"$root/dv/top" +incdir+"$root/dv/top/tests" $bench_files
      status=$?
      if [ $status -ne 0 ]; then
        show_tail "$work/build.log"
        progress=""
        if ls "$work"/obj/*.cpp >/dev/null 2>&1; then
          progress=" after $(du -c -m "$work"/obj/*.cpp | tail -n 1 | cut -f 1) MB of C++ in"
          progress="$progress $(ls "$work"/obj/*.cpp | wc -l) files, $(ls "$work"/obj/*.o 2>/dev/null | wc -l) compiled"
        fi
        fail "$(limit_reason "build" "$work/build.log" $status)$progress"
      fi
      echo "$stamp" >"$work/obj/stamp"
    fi

    # RUNS
    # main covers the data path and regs the register path. The reset test is
    # left out, because a small chip never keeps every part busy for it.
    cd "$work"
    failed=""
    for test in "${tests[@]}"; do
      set -- $test
      log=$work/$1.log
      limited "$log" "$work/obj/Vtb_gate_top" +verilator+rand+reset+2 +verilator+seed+1 +test="$@"
      status=$?
      grep -E "^(gate-level test|TEST)|FAIL|%Error|%Fatal|Assertion failed" "$log" | head -n 12
      if [ $status -ne 0 ] || grep -q -E "^(%Error|%Fatal)|FAIL|Assertion failed" "$log" ||
        ! grep -q "^TEST PASSED" "$log"; then
        failed="$failed, $(limit_reason "$1" "$log" $status)"
      fi
    done
    [ -z "$failed" ] || fail "test ${failed#, }"
    ;;
esac

echo "gate $name: passed"
