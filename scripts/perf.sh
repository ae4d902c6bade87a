#!/usr/bin/env bash
# Usage: scripts/perf.sh [--quick] [region] [buffer] [top] [link], all sections by default
# PERF_OUT replaces the output folder build/perf. PERF_TOP_LIMIT and
# PERF_TOP_BUDGET replace the seconds allowed to one segment of an RTL chip
# run. PERF_TOP_SIZES picks the chip sizes (8x8 48x2). PERF_TOP_SEGMENTS and
# PERF_TOP_TRIGGERS set the segments and triggers of every size, and
# PERF_TOP_SEGMENTS_48x2 or PERF_TOP_TRIGGERS_8x8 those of one size.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_ROOT=$root
out=${PERF_OUT:-$root/build/perf}
mkdir -p "$out"
flags="--timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique"
model=$root/scripts/loss_model.py

triggers=20000
region_crossings=60000
replica_crossings=1000000
full_limit=7200  # seconds an RTL chip run may take for the full trigger count
top_budget=5400  # seconds of an RTL chip run that would take longer
if [ "${1:-}" = "--quick" ]; then
  triggers=2000
  region_crossings=6000
  replica_crossings=100000
  full_limit=600
  top_budget=600
  shift
fi
top_sizes=${PERF_TOP_SIZES:-8x8 48x2}
full_limit=${PERF_TOP_LIMIT:-$full_limit}
top_budget=${PERF_TOP_BUDGET:-$top_budget}
sections=" ${*:-region buffer top link} "

failed=0
summary=()

report() {
  local line="$*"
  summary+=("make perf: $line")
  case "$line" in
  *": PASS") ;;
  *) failed=1 ;;
  esac
}

# Figures kept for comparison, with no target of their own.
note() {
  summary+=("make perf: $*")
}

# setting NAME SIZE DEFAULT reads NAME_SIZE, then NAME, then the default.
setting() {
  local sized=$1_$2
  echo "${!sized:-${!1:-$3}}"
}

# A missing field leaves the expression unparsable, which is a miss.
verdict() {
  python3 -c "print('PASS' if ($1) else 'MISS')" 2>/dev/null || echo MISS
}

field() {
  awk -v tag="$2" -v key="$3" '$1 == "perf" && $2 == tag {
    for (i = 2; i < NF; i++) if ($i == key) { print $(i + 1); exit }
  }' "$1" 2>/dev/null
}

# Each output line of the loss model carries its own verdict.
model_lines() {
  local lines line
  if lines=$(python3 "$model" "$@") && [ -n "$lines" ]; then
    while IFS= read -r line; do
      report "$line"
    done <<<"$lines"
  else
    report "loss model $1 of $(basename "${!#}") failed: MISS"
  fi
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
# Assertions may not stop a run, so that its figures are still printed. The
# time-out is twice the planned limit, so that a loaded machine does not cut a
# run the plan allowed.
run() {
  local name=$1 variant=$2 seed=$3 log=$4
  shift 4
  rm -f "$log"
  (cd "$out/$name" && timeout $((2 * full_limit > 14400 ? 2 * full_limit : 14400)) "./obj$variant/Vtb_perf_$name" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+error+limit+1000000 "$@" >"$log" 2>&1)
}

# A run passes when it printed TEST PASSED and nothing failed. Every failed
# assertion is reported as a miss.
finished() {
  local log=$1 failures first
  failures=$(grep -c "Assertion failed" "$log" 2>/dev/null)
  if [ "${failures:-0}" -ne 0 ]; then
    first=$(grep -m 1 -o "Assertion failed in [^:]*" "$log")
    report "${log#"$out"/}: $failures assertion failures, first: $first: MISS"
  fi
  if [ ! -f "$log" ] || grep -q -E "^%(Fatal|Error)|FAIL" "$log" || ! grep -q "^TEST PASSED" "$log"; then
    [ -f "$log" ] && grep -m 10 -E "FAIL|^%(Fatal|Error)" "$log"
    return 1
  fi
}

# REGION OVERFLOW AGAINST THE LOSS MODEL
# Each rate takes its own seed, so the three runs are independent samples. The
# replica repeats each rate with many more crossings, which shows the model's
# own error apart from the statistics of the RTL runs.
if [[ $sections == *" region "* ]] && build region "" tb_perf_region omr_pixel_region; then
  log=$out/region/rate1000.log
  run region "" 1 "$log" +rate_milli=1000 +crossings=$((region_crossings / 10))
  if ! finished "$log"; then
    report "region run at the design rate did not complete: MISS"
  elif ! picks=$(python3 "$model" choose "$log"); then
    report "loss model found no three rates: MISS"
  else
    read -r -a rates <<<"$picks"
    logs=()
    replicas=()
    for index in 0 1 2; do
      logs+=("$out/region/rate${rates[index]}.log")
      replicas+=("$out/region/replica${rates[index]}.log")
    done
    run region "" 2 "${logs[0]}" +rate_milli="${rates[0]}" +crossings="$region_crossings" &
    run region "" 3 "${logs[1]}" +rate_milli="${rates[1]}" +crossings="$region_crossings" &
    wait
    run region "" 4 "${logs[2]}" +rate_milli="${rates[2]}" +crossings="$region_crossings" &
    for index in 0 1 2; do
      python3 "$model" replica --replica "${rates[index]}" "$replica_crossings" $((index + 2)) \
        >"${replicas[index]}" 2>&1
    done
    wait
    for index in 0 1 2; do
      if finished "${logs[index]}"; then
        model_lines compare "${logs[index]}"
        model_lines agree "${logs[index]}" "${replicas[index]}"
      else
        report "region run $(basename "${logs[index]}") did not complete: MISS"
      fi
      model_lines compare --source "replica, $replica_crossings crossings" "${replicas[index]}"
    done
  fi
fi

# INEFFICIENCY FROM THE REGION MODEL
# The raised run gives the region overflow at 1.5 times the rate, which the
# link bench does not see.
if [[ $sections == *" buffer "* ]] && build buffer "" tb_perf_buffer ""; then
  run buffer "" 1 "$out/buffer/design.log" +triggers="$triggers" &
  run buffer "" 2 "$out/buffer/raised.log" +triggers="$triggers" +rate_milli=1500 &
  wait
  for log in "$out/buffer/design.log" "$out/buffer/raised.log"; do
    if finished "$log"; then
      value=$(field "$log" inefficiency inefficiency)
      count=$(field "$log" buffer triggers)
      lost=$(field "$log" hits lost)
      hits=$(field "$log" hits hits)
      if [ "$log" = "$out/buffer/design.log" ]; then
        report "inefficiency at the design point: $value, $lost of $hits hits over $count triggers" \
          "(region model): $(verdict "$value < 0.001 and $count >= 20000")"
      else
        report "hits of triggered crossings lost to region overflow at 1.5 x design rate: $value," \
          "$lost of $hits over $count triggers (region model): $(verdict "$lost == 0 and $count >= 20000")"
      fi
    else
      report "region model run $(basename "$log") did not complete: MISS"
    fi
  done
fi

# INEFFICIENCY ON THE RTL CHIP
# A short run of each size gives its speed. A size may be split into segments
# with seeds 1, 2 and so on, which run in parallel with equal shares of the
# triggers and are merged into one figure set. The full trigger count runs only
# if one segment of it fits in full_limit, otherwise as many triggers as fit in
# top_budget.
variants=()
for size in $top_sizes; do
  variants+=("_$size")
done

# share COUNT SEGMENTS INDEX
share() {
  echo $(($1 / $2 + ($3 <= $1 % $2 ? 1 : 0)))
}

top_ready=1
if [[ $sections == *" top "* ]]; then
  for variant in "${variants[@]}"; do
    rows=${variant#_}
    build top "$variant" tb_perf_top omr_core -GCORE_ROWS="${rows%x*}" -GCORE_COLS="${rows#*x}" ||
      top_ready=0
  done
fi
if [[ $sections == *" top "* ]] && [ "$top_ready" = 1 ]; then
  for variant in "${variants[@]}"; do
    (
      start=$(date +%s)
      run top "$variant" 1 "$out/top/speed$variant.log" +triggers=100
      echo $(($(date +%s) - start)) >"$out/top/speed$variant.seconds"
    ) &
  done
  wait
  for variant in "${variants[@]}"; do
    size=${variant#_}
    segments=$(setting PERF_TOP_SEGMENTS "$size" 1)
    wanted=$(setting PERF_TOP_TRIGGERS "$size" "$triggers")
    if ! [[ $segments =~ ^[1-9][0-9]*$ && $wanted =~ ^[1-9][0-9]*$ ]]; then
      report "segments $segments and triggers $wanted of the $size RTL chip are not counts: MISS"
      segments=1
      wanted=0
    fi
    rm -f "$out/top/design$variant".log "$out/top/design$variant".seg*.log
    clocks=$(field "$out/top/speed$variant.log" top clocks)
    seconds=$(cat "$out/top/speed$variant.seconds")
    plan=$(python3 -c "
speed = ${clocks:-0} / $seconds
needed = (1200 + 500 + 40 * -(-$wanted // $segments) + 1000) * 8
fit = $segments * int(($top_budget * speed / 8 - 2700) / 40)
count = $wanted if needed / speed <= $full_limit else min(fit, $wanted)
print(max(count, 0), round(speed), round((2700 + 40 * 20000) * 8 / speed / 3600, 1))" 2>/dev/null) ||
      plan="0 0 0"
    read -r count speed hours <<<"$plan"
    echo "$count $speed $hours $segments" >"$out/top/plan$variant"
    for ((segment = 1; segment <= segments; segment++)); do
      part=$(share "$count" "$segments" "$segment")
      [ "$part" -gt 0 ] && run top "$variant" "$segment" "$out/top/design$variant.seg$segment.log" \
        +triggers="$part" &
    done
  done
  wait
  for variant in "${variants[@]}"; do
    log=$out/top/design$variant.log
    size=${variant#_}
    finished "$out/top/speed$variant.log" || report "speed run of the RTL chip, $size cores, failed: MISS"
    read -r count speed hours segments <"$out/top/plan$variant"
    parts=()
    for ((segment = 1; segment <= segments; segment++)); do
      part=$(share "$count" "$segments" "$segment")
      finished "${log%.log}.seg$segment.log" || report "segment $segment of the RTL chip run, $size" \
        "cores (seed $segment, $part triggers), did not complete: MISS"
      parts+=("$segment:${log%.log}.seg$segment.log")
    done
    if ! problem=$(python3 "$root/scripts/perf_merge.py" "$log" "${parts[@]}" 2>&1); then
      report "inefficiency on the RTL chip, $size cores: no figure, ${problem//"$out"\//}: MISS"
      continue
    fi
    value=$(field "$log" inefficiency inefficiency)
    sent=$(field "$log" top triggers)
    lost=$(field "$log" hits lost)
    hits=$(field "$log" hits hits)
    short=""
    [ "${sent:-0}" -lt 20000 ] && short=" (short of 20,000 at $speed clocks/s, 20,000 take $hours core-hours)"
    report "inefficiency on the RTL chip, $size cores: $value, $lost of $hits hits over $sent" \
      "triggers in $segments segments (seeds $(field "$log" segments seeds))$short:" \
      "$(verdict "$value < 0.001 and $sent >= 20000")"
  done
fi

# MATRIX MODEL AGAINST THE RTL CHIP
# The RTL chip runs hold every column token against the clock at which the
# matrix model of the link bench would have sent it. At 8 x 8 the model may
# never be the earlier. The 48-core column sets the delay of the full-size link
# runs, raised by its largest lateness. The model then repeats each RTL run
# with its size, segments, seeds and trigger counts, so that latency and load
# can be compared.
needed=""
link_ready=1
if [[ $sections == *" link "* ]]; then
  for variant in "${variants[@]}"; do
    rows=${variant#_}
    build link "$variant" tb_perf_link "" -GCORE_ROWS="${rows%x*}" -GCORE_COLS="${rows#*x}" ||
      link_ready=0
  done
fi
if [[ $sections == *" link "* ]] && [ "$link_ready" = 1 ]; then
  for variant in "${variants[@]}"; do
    rm -f "$out/link/model$variant".log "$out/link/model$variant".seg*.log
    IFS=, read -r -a seeds <<<"$(field "$out/top/design$variant.log" segments seeds)"
    IFS=, read -r -a counts <<<"$(field "$out/top/design$variant.log" segments triggers)"
    parts=()
    for index in "${!seeds[@]}"; do
      run link "$variant" "${seeds[index]}" "$out/link/model$variant.seg${seeds[index]}.log" \
        +triggers="${counts[index]}" &
      parts+=("${seeds[index]}:$out/link/model$variant.seg${seeds[index]}.log")
    done
    echo "${parts[*]}" >"$out/link/parts$variant"
  done
  wait
  for variant in "${variants[@]}"; do
    rtl=$out/top/design$variant.log
    model_log=$out/link/model$variant.log
    size=${variant#_}
    rows=${size%x*}
    read -r -a parts <"$out/link/parts$variant"
    if [ "${#parts[@]}" -eq 0 ]; then
      echo "FAIL no RTL segments to repeat" >"$model_log"
    else
      for part in "${parts[@]}"; do
        finished "${part#*:}" || report "model segment ${part#*"$out"/} did not complete: MISS"
      done
      python3 "$root/scripts/perf_merge.py" "$model_log" "${parts[@]}"
    fi
    tokens=$(field "$rtl" column_model tokens)
    latest=$(field "$rtl" column_model latest)
    delay=$(field "$rtl" column_model delay)
    line="column tokens of the RTL chip, $size cores, against the link model (first word $delay"
    line+=" clocks after the broadcast): $(field "$rtl" column_model late) of $tokens later, the"
    line+=" latest by $latest clocks, $(field "$rtl" column_stalls column_stalls) column stall clocks"
    if [ "$rows" = 48 ]; then
      note "$line, which set the delay of the full-size link runs"
      needed=$(python3 -c "print($delay + max($latest, 0))" 2>/dev/null)
    else
      report "$line: $(verdict "$latest <= 0")"
    fi
    if finished "$model_log"; then
      figures=()
      for log in "$rtl" "$model_log"; do
        figures+=("$(field "$log" latency_ns p50)/$(field "$log" latency_ns p999)/$(field "$log" latency_ns max)")
        figures+=("$(field "$log" payload payload)")
      done
      note "latency p50/p999/max and payload of the $size chip, $(field "$rtl" top triggers) triggers" \
        "in $(field "$model_log" segments segments) segments (seeds $(field "$model_log" segments seeds))" \
        "(no target): RTL ${figures[0]} ns, ${figures[1]}, model ${figures[2]} ns, ${figures[3]}"
    else
      report "model run of the $size chip did not complete: MISS"
    fi
  done
fi

# LINK LOAD AND LATENCY
if [[ $sections == *" link "* ]] && build link "" tb_perf_link ""; then
  delay=()
  [ -n "$needed" ] && delay=(+column_delay="$needed")
  run link "" 1 "$out/link/design.log" +triggers="$triggers" +rate_milli=1000 "${delay[@]}" &
  run link "" 2 "$out/link/raised.log" +triggers="$triggers" +rate_milli=1500 "${delay[@]}" &
  wait
  used=$(field "$out/link/design.log" link column_delay)
  report "column delay of the full-size link runs: $used clocks, where the 48-core RTL column" \
    "needs ${needed:-an unknown number}: $(verdict "$used >= $needed")"
  log=$out/link/design.log
  if finished "$log"; then
    payload=$(field "$log" payload payload)
    truncated=$(field "$log" records truncated)
    p999=$(field "$log" latency_ns p999)
    count=$(field "$log" link triggers)
    report "payload at the design point: $payload of four-lane capacity, $truncated truncated," \
      "$count triggers: $(verdict "$payload <= 0.75 and $truncated == 0 and $count >= 20000")"
    report "99.9th-percentile trigger-to-last-word latency: $p999 ns over $count triggers," \
      "column delay $(field "$log" link column_delay) clocks: $(verdict "$p999 < 4000 and $count >= 20000")"
  else
    report "link run at the design point did not complete: MISS"
  fi
  log=$out/link/raised.log
  if finished "$log"; then
    empty=$(field "$log" records empty)
    truncated=$(field "$log" records truncated)
    payload=$(field "$log" payload payload)
    count=$(field "$log" link triggers)
    report "1.5 x design rate at the periphery: every event complete, $empty without a tag," \
      "$truncated truncated, payload $payload, $count triggers: $(verdict "$empty == 0 and $count >= 20000")"
  else
    report "link run at 1.5 x design rate did not complete or lost data: MISS"
  fi
fi

printf '%s\n' "${summary[@]}"
exit $failed
