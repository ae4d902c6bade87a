#!/usr/bin/env bash
# Usage: scripts/perf.sh [--quick] [region] [buffer] [top] [link], all sections by default
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_ROOT=$root
out=$root/build/perf
mkdir -p "$out"
flags="--timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique"

triggers=20000
region_crossings=60000
full_limit=7200  # seconds an RTL chip run may take for the full trigger count
top_budget=5400  # seconds of an RTL chip run that would take longer
if [ "${1:-}" = "--quick" ]; then
  triggers=2000
  region_crossings=6000
  full_limit=600
  top_budget=600
  shift
fi
sections=" ${*:-region buffer top link} "

failed=0
summary=()

report() {
  summary+=("make perf: $1")
  case "$1" in
  *": PASS") ;;
  *) failed=1 ;;
  esac
}

# A missing field leaves the expression unparsable, which is a miss.
verdict() {
  python3 -c "print('PASS' if ($1) else 'MISS')" 2>/dev/null || echo MISS
}

field() {
  awk -v tag="$2" -v key="$3" '$1 == "perf" && $2 == tag {
    for (i = 2; i < NF; i++) if ($i == key) { print $(i + 1); exit }
  }' "$1"
}

# build NAME VARIANT TOP LIBRARY [VERILATOR ARGUMENTS]
# A library (omr_core or omr_pixel_region) is compiled once with --lib-create
# and linked into the bench, because Verilator otherwise compiles and schedules
# every instance on its own.
built_libraries=" "
build() {
  local name=$1 variant=$2 top=$3 library=$4 dir=$out/$1 list pattern
  local extra=()
  shift 4
  mkdir -p "$dir"
  "$root/scripts/flatten_list.sh" "$root/dv/perf/$name.f" >"$dir/files.f"
  list=$dir/files.f
  if [ -n "$library" ]; then
    pattern='/(omr_pixel_region|omr_core_config|omr_core_readout|omr_core|omr_column_stage)\.sv$'
    [ "$library" = omr_pixel_region ] && pattern='/omr_pixel_region\.sv$'
    grep -E -- "$pattern|^\+incdir|/pkg/|/wrap/" "$list" >"$dir/library.f"
    grep -v -E -- "$pattern" "$list" >"$dir/parent.f"
    echo "$dir/lib/$library.sv" >>"$dir/parent.f"
    list=$dir/parent.f
    extra=("$dir/lib/lib$library.a" -Wno-PINNOTFOUND)
    if [[ $built_libraries != *" $name "* ]]; then
      rm -f "$dir/lib/lib$library.a"
      verilator --cc --build --lib-create "$library" --top-module "$library" -GBUFFER_DEPTH=8 $flags \
        -j 2 --Mdir "$dir/lib" -f "$dir/library.f" >"$dir/library.log" 2>&1 || {
        tail -n 20 "$dir/library.log"
        report "build of the $library library for $name failed: MISS"
        return 1
      }
      built_libraries+="$name "
    fi
  fi
  verilator --binary $flags -j 2 --Mdir "$dir/obj$variant" --top-module "$top" -f "$list" \
    "${extra[@]}" "$@" >"$dir/build$variant.log" 2>&1 || {
    tail -n 20 "$dir/build$variant.log"
    report "build of $name$variant failed: MISS"
    return 1
  }
}

# run NAME VARIANT SEED LOG [PLUSARGS]
# Assertions may not stop a run, so that its figures are still printed, but
# each failed one is reported as a miss.
run() {
  local name=$1 variant=$2 seed=$3 log=$4 failures
  shift 4
  (cd "$out/$name" && timeout 14400 "./obj$variant/Vtb_perf_$name" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+error+limit+1000000 "$@" >"$log" 2>&1)
  failures=$(grep -c "Assertion failed" "$log")
  if [ "$failures" -ne 0 ]; then
    report "$(basename "$log") run: $failures assertion failures, first: $(grep -m 1 -o "Assertion failed in [^:]*" "$log"): MISS"
  fi
  if grep -q -E "^%Fatal|FAIL" "$log" || ! grep -q "^TEST PASSED" "$log"; then
    grep -m 10 -E "FAIL|%Fatal" "$log"
    return 1
  fi
}

# REGION OVERFLOW AGAINST THE LOSS MODEL
# Each rate takes its own seed, so the three runs are independent samples.
if [[ $sections == *" region "* ]] && build region "" tb_perf_region omr_pixel_region; then
  if run region "" 1 "$out/region/rate1000.log" +rate_milli=1000 +crossings=$((region_crossings / 10)); then
    if picks=$(python3 "$root/scripts/loss_model.py" choose "$out/region/rate1000.log"); then
      read -r -a rates <<<"$picks"
      logs=()
      for index in 0 1 2; do
        logs+=("$out/region/rate${rates[index]}.log")
      done
      run region "" 2 "${logs[0]}" +rate_milli="${rates[0]}" +crossings="$region_crossings" &
      run region "" 3 "${logs[1]}" +rate_milli="${rates[1]}" +crossings="$region_crossings" &
      wait
      run region "" 4 "${logs[2]}" +rate_milli="${rates[2]}" +crossings="$region_crossings"
      while IFS= read -r line; do
        report "$line"
      done < <(python3 "$root/scripts/loss_model.py" compare "${logs[@]}" || echo "loss model comparison failed: MISS")
      for log in "${logs[@]}"; do
        grep -q "^TEST PASSED" "$log" || report "region run $(basename "$log") did not complete: MISS"
      done
    else
      report "loss model found no three rates: MISS"
    fi
  else
    report "region run at the design rate did not complete: MISS"
  fi
fi

# INEFFICIENCY FROM THE REGION MODEL
if [[ $sections == *" buffer "* ]] && build buffer "" tb_perf_buffer ""; then
  log=$out/buffer/design.log
  if run buffer "" 1 "$log" +triggers="$triggers"; then
    value=$(field "$log" inefficiency inefficiency)
    count=$(field "$log" buffer triggers)
    report "inefficiency at the design point: $value over $count triggers (region model): $(verdict "$value < 0.001 and $count >= 20000")"
  else
    report "inefficiency run of the region model did not complete: MISS"
  fi
fi

# INEFFICIENCY ON THE RTL CHIP
# A short run of each size gives its speed. The full trigger count runs only if
# it fits in two hours, otherwise as many triggers as fit in top_budget.
variants=(_8x8 _48x2)
if [[ $sections == *" top "* ]] &&
  build top _8x8 tb_perf_top omr_core -GCORE_ROWS=8 -GCORE_COLS=8 &&
  build top _48x2 tb_perf_top omr_core -GCORE_ROWS=48 -GCORE_COLS=2; then
  for variant in "${variants[@]}"; do
    (
      start=$(date +%s)
      run top "$variant" 1 "$out/top/speed$variant.log" +triggers=100
      echo $(($(date +%s) - start)) >"$out/top/speed$variant.seconds"
    ) &
  done
  wait
  for variant in "${variants[@]}"; do
    clocks=$(field "$out/top/speed$variant.log" top clocks)
    seconds=$(cat "$out/top/speed$variant.seconds")
    plan=$(python3 -c "
speed = $clocks / $seconds
needed = (1200 + 500 + 40 * $triggers + 1000) * 8
count = $triggers if needed / speed <= $full_limit else int(($top_budget * speed / 8 - 2700) / 40)
print(count, round(speed), round(needed / speed / 3600, 1))" 2>/dev/null) || plan="0 0 0"
    read -r count speed hours <<<"$plan"
    echo "$count $speed $hours" >"$out/top/plan$variant"
    [ "$count" -gt 0 ] && run top "$variant" 1 "$out/top/design$variant.log" +triggers="$count" &
  done
  wait
  for variant in "${variants[@]}"; do
    log=$out/top/design$variant.log
    read -r count speed hours <"$out/top/plan$variant"
    value=$(field "$log" inefficiency inefficiency)
    sent=$(field "$log" top triggers)
    lost=$(field "$log" hits lost)
    hits=$(field "$log" hits hits)
    short=""
    [ "${sent:-0}" -lt 20000 ] && short=" (short of 20,000, $speed clocks/s, 20,000 would take $hours h)"
    report "inefficiency on the RTL chip, ${variant#_} cores: $value, $lost of $hits hits over $sent triggers$short: $(verdict "$value < 0.001 and $sent >= 20000")"
  done
fi

# LINK LOAD AND LATENCY
if [[ $sections == *" link "* ]] && build link "" tb_perf_link ""; then
  log=$out/link/design.log
  if run link "" 1 "$log" +triggers="$triggers" +rate_milli=1000; then
    payload=$(field "$log" payload payload)
    truncated=$(field "$log" records truncated)
    p999=$(field "$log" latency_ns p999)
    count=$(field "$log" link triggers)
    report "payload at the design point: $payload of four-lane capacity, $truncated truncated, $count triggers: $(verdict "$payload <= 0.75 and $truncated == 0 and $count >= 20000")"
    report "99.9th-percentile trigger-to-last-word latency: $p999 ns over $count triggers: $(verdict "$p999 < 4000 and $count >= 20000")"
  else
    report "link run at the design point did not complete: MISS"
  fi
  log=$out/link/raised.log
  if run link "" 1 "$log" +triggers="$triggers" +rate_milli=1500; then
    empty=$(field "$log" records empty)
    payload=$(field "$log" payload payload)
    count=$(field "$log" link triggers)
    report "1.5 x design rate: every event complete, $empty without a tag, payload $payload, $count triggers: $(verdict "$empty == 0 and $count >= 20000")"
  else
    report "link run at 1.5 x design rate did not complete or lost data: MISS"
  fi
fi

printf '%s\n' "${summary[@]}"
exit $failed
