#!/usr/bin/env bash
# Usage: scripts/perf.sh [--quick] [region] [buffer] [top] [link], all sections by default
# PERF_OUT replaces the output folder build/perf. PERF_TOP_SIZES picks the chip sizes run at
# the design point (8x8 48x2). PERF_TOP_SEGMENTS, PERF_TOP_TRIGGERS and PERF_TOP_FIRST_SEED
# set the segments, triggers and first seed of every RTL chip run, and the same names ending
# in _8x8, _48x2, _raised or _one_lane set them for one run. The raised run is the 8 x 8 chip
# at 1.5 times the design rate. The one_lane run is the 24 x 28 chip at that rate with the LINK
# register set to one lane, which loads its lane about as much as the full chip loads four. It
# takes 300 triggers unless set, 20 with --quick.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_ROOT=$root
out=${PERF_OUT:-$root/build/perf}
mkdir -p "$out"
flags="--timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique"
model=$root/scripts/loss_model.py

triggers=20000
top_triggers=20000
one_lane_triggers=300
region_crossings=60000
replica_crossings=1000000
if [ "${1:-}" = "--quick" ]; then
  triggers=2000
  top_triggers=200
  one_lane_triggers=20
  region_crossings=6000
  replica_crossings=100000
  shift
fi
top_sizes=${PERF_TOP_SIZES:-8x8 48x2}
sections=" ${*:-region buffer top link} "

failed=0
summary=()

report() {
  summary+=("make perf: $*")
  [[ "$*" == *": PASS" ]] || failed=1
}

# Figures kept for comparison, with no target of their own
note() {
  summary+=("make perf: $*")
}

# setting NAME KEY DEFAULT reads NAME_KEY, then NAME, then the default.
setting() {
  local keyed=$1_$2
  echo "${!keyed:-${!1:-$3}}"
}

# percent PART WHOLE
percent() {
  python3 -c "print(f'{100 * $1 / $2:.3g} %')" 2>/dev/null || echo "unknown share"
}

# A missing field leaves the expression unparsable, which is a miss. The
# expression may come in several words.
verdict() {
  python3 -c "print('PASS' if ($*) else 'MISS')" 2>/dev/null || echo MISS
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
# A library (omr_core or omr_pixel_region) is compiled once with --lib-create and linked into
# the bench, because Verilator otherwise compiles and schedules every instance on its own.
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
      verilator --cc --build --lib-create "$library" --top-module "$library" -GBUFFER_DEPTH=8 \
        $flags -j 2 --Mdir "$dir/lib" -f "$dir/library.f" >"$dir/library.log" 2>&1 || {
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
# Assertions may not stop a run, so that its figures are still printed. A run is stopped
# after eight hours, four times the longest segment planned on a loaded machine.
run() {
  local name=$1 variant=$2 seed=$3 log=$4
  shift 4
  rm -f "$log"
  (cd "$out/$name" && timeout 28800 "./obj$variant/Vtb_perf_$name" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +verilator+error+limit+1000000 "$@" >"$log" 2>&1)
}

# A run passes when it printed TEST PASSED and nothing failed. Every failed assertion is
# reported as a miss.
finished() {
  local log=$1 failures first
  failures=$(grep -c "Assertion failed" "$log" 2>/dev/null)
  if [ "${failures:-0}" -ne 0 ]; then
    first=$(grep -m 1 -o "Assertion failed in [^:]*" "$log")
    report "${log#"$out"/}: $failures assertion failures, first: $first: MISS"
  fi
  if [ ! -f "$log" ] || grep -q -E "^%(Fatal|Error)|FAIL" "$log" ||
    ! grep -q "^TEST PASSED" "$log"; then
    [ -f "$log" ] && grep -m 10 -E "FAIL|^%(Fatal|Error)" "$log"
    return 1
  fi
}

# REGION OVERFLOW AGAINST THE LOSS MODEL
# Each rate takes its own seed, so the three runs are independent samples. The replica
# repeats each rate with many more crossings, which shows the model's own error apart from
# the statistics of the RTL runs.
if [[ $sections == *" region "* ]] && build region "" tb_perf_region omr_pixel_region; then
  log=$out/region/rate1000.log
  run region "" 1 "$log" +rate_milli=1000 +crossings=$((region_crossings / 10))
  if ! finished "$log"; then
    report "region run at the design rate did not complete: MISS"
  elif ! picks=$(python3 "$model" choose "$log"); then
    report "loss model found no three rates: MISS"
  else
    read -r -a rates <<<"$picks"
    # Two region runs at a time, the third beside the replicas
    for index in 0 1 2; do
      run region "" $((index + 2)) "$out/region/rate${rates[index]}.log" \
        +rate_milli="${rates[index]}" +crossings="$region_crossings" &
      [ $index = 1 ] && wait
    done
    for index in 0 1 2; do
      python3 "$model" replica --replica "${rates[index]}" "$replica_crossings" $((index + 2)) \
        >"$out/region/replica${rates[index]}.log" 2>&1
    done
    wait
    for rate in "${rates[@]}"; do
      log=$out/region/rate$rate.log
      if finished "$log"; then
        model_lines compare "$log"
        model_lines agree "$log" "$out/region/replica$rate.log"
      else
        report "region run $(basename "$log") did not complete: MISS"
      fi
      model_lines compare --source "replica, $replica_crossings crossings" \
        "$out/region/replica$rate.log"
    done
  fi
fi

# INEFFICIENCY FROM THE REGION MODEL
# The raised run gives the region overflow of the full-size matrix at 1.5 times the rate.
if [[ $sections == *" buffer "* ]] && build buffer "" tb_perf_buffer ""; then
  run buffer "" 1 "$out/buffer/design.log" +triggers="$triggers" &
  run buffer "" 2 "$out/buffer/raised.log" +triggers="$triggers" +rate_milli=1500 &
  wait
  for mode in design raised; do
    log=$out/buffer/$mode.log
    if ! finished "$log"; then
      report "region model run $mode did not complete: MISS"
      continue
    fi
    value=$(field "$log" inefficiency inefficiency)
    count=$(field "$log" buffer triggers)
    lost=$(field "$log" hits lost)
    figures="$value, $lost of $(field "$log" hits hits) hits over $count triggers (region model)"
    if [ $mode = design ]; then
      report "inefficiency at the design point: $figures:" \
        "$(verdict "$value < 0.001 and $count >= 20000")"
    else
      report "hits of triggered crossings lost to region overflow at 1.5 x design rate:" \
        "$figures: $(verdict "$lost == 0 and $count >= 20000")"
    fi
  done
fi

# RTL CHIP
# Every run is split into segments with seeds counting up from its first seed. The segments
# run side by side with equal shares of the triggers and are merged into one figure set. A run
# with fewer triggers than its minimum is a miss.
top_runs=()
for size in $top_sizes; do
  top_runs+=("design_$size $size $size 1000 4 20000")
done
top_runs+=("raised_8x8 raised 8x8 1500 4 20000")
top_runs+=("one_lane_24x28 one_lane 24x28 1500 1 $one_lane_triggers")

# share COUNT SEGMENTS INDEX, with INDEX from 1
share() {
  echo $(($1 / $2 + ($3 <= $1 % $2 ? 1 : 0)))
}

top_ready=1
if [[ $sections == *" top "* ]]; then
  for size in $(printf '%s\n' $top_sizes 8x8 24x28 | sort -u); do
    build top "_$size" tb_perf_top omr_core -GCORE_ROWS="${size%x*}" -GCORE_COLS="${size#*x}" ||
      top_ready=0
  done
fi
if [[ $sections == *" top "* ]] && [ "$top_ready" = 1 ]; then
  declare -A plans
  for entry in "${top_runs[@]}"; do
    read -r label key size rate lanes minimum <<<"$entry"
    rm -f "$out/top/$label".log "$out/top/$label".seg*.log
    count=$(setting PERF_TOP_SEGMENTS "$key" 1)
    wanted=$top_triggers
    [ "$key" = one_lane ] && wanted=$one_lane_triggers
    wanted=$(setting PERF_TOP_TRIGGERS "$key" "$wanted")
    first=$(setting PERF_TOP_FIRST_SEED "$key" 1)
    plans[$label]="$count $wanted $first"
    [[ "$count $wanted $first" =~ ^[1-9][0-9]*\ [1-9][0-9]*\ [1-9][0-9]*$ ]] || continue
    lane_mode=()
    [ "$lanes" != 4 ] && lane_mode=(+lanes="$lanes")
    for ((index = 1; index <= count; index++)); do
      run top "_$size" $((first + index - 1)) "$out/top/$label.seg$((first + index - 1)).log" \
        +triggers="$(share "$wanted" "$count" "$index")" +rate_milli="$rate" "${lane_mode[@]}" &
    done
  done
  wait
  for entry in "${top_runs[@]}"; do
    read -r label key size rate lanes minimum <<<"$entry"
    log=$out/top/$label.log
    what="RTL chip, $size cores"
    [ "$key" = raised ] && what="RTL chip at 1.5 x design rate, $size cores"
    [ "$key" = one_lane ] && what="RTL chip at 1.5 x design rate on one lane, $size cores"
    read -r count wanted first <<<"${plans[$label]}"
    if ! [[ "$count $wanted $first" =~ ^[1-9][0-9]*\ [1-9][0-9]*\ [1-9][0-9]*$ ]]; then
      report "$what: segments $count, triggers $wanted and first seed $first: MISS"
      continue
    fi
    parts=()
    for ((seed = first; seed < first + count; seed++)); do
      finished "${log%.log}.seg$seed.log" ||
        report "segment with seed $seed of the $what did not complete: MISS"
      parts+=("$seed:${log%.log}.seg$seed.log")
    done
    if ! problem=$(python3 "$root/scripts/perf_merge.py" "$log" "${parts[@]}" 2>&1); then
      report "$what: no figure, ${problem//"$out"\//}: MISS"
      continue
    fi
    sent=$(field "$log" top triggers)
    hits=$(field "$log" hits hits)
    runs="$sent triggers in $count segments (seeds $(field "$log" segments seeds))"
    if [[ $label == design_* ]]; then
      value=$(field "$log" inefficiency inefficiency)
      report "inefficiency on the $what: $value, $(field "$log" hits lost) of $hits hits over" \
        "$runs: $(verdict "$value < 0.001 and $sent >= $minimum")"
      continue
    fi

    # Hits lost after the regions must be none, except those cut from flagged events. The
    # split rests on the bench's buffer rule, which must lose exactly what the chip reports.
    readout=$(field "$log" overflow readout_lost)
    cut=$(field "$log" overflow cut)
    found=$(field "$log" overflow found)
    mismatches=$(field "$log" region_loss mismatches)
    unmatched=$(field "$log" region_loss unmatched)
    report "readout path of the $what: $readout hits lost after the regions, $cut cut from" \
      "flagged events, $found read that the buffer rule lost, $mismatches crossings where the" \
      "buffer rule and the chip counted different losses, $unmatched broadcasts without an" \
      "event, $runs: $(verdict "$readout == 0 and $found == 0 and $mismatches == 0 and" \
      "$unmatched == 0 and $sent >= $minimum")"
    lost=$(field "$log" overflow lost)
    busy=$(field "$log" overflow drain_busy)
    edges=$(field "$log" region_loss edges)
    note "region overflow of the $what (no target of its own): $lost of $hits hits of" \
      "triggered crossings ($(percent "$lost" "$hits")), $busy of them drain-busy" \
      "($(percent "$busy" "$lost")); $edges leading edges lost in all crossings (chip" \
      "$(field "$log" region_loss chip)), $(field "$log" region_loss drain_busy) drain-busy," \
      "$(field "$log" region_loss expired) past their expiry"

    # The buffer rule names the events that miss a hit of their crossing, or a partner of the
    # next one that association would have moved in. Each must carry the lost or truncated flag.
    events=$(field "$log" top events)
    flagged=$(field "$log" lost_flag events)
    unflagged=$(field "$log" lost_flag unflagged_misses)
    report "lost flag of the $what: $unflagged events miss a hit without the lost or truncated" \
      "flag, $flagged of $events events flagged lost ($(percent "$flagged" "$events")), of them" \
      "$(field "$log" lost_flag complete) missing no hit and" \
      "$(field "$log" lost_flag unexplained) without a lost edge in their crossing or the next," \
      "$runs:" \
      "$(verdict "$unflagged == 0 and $sent >= $minimum")"
    if [ "$lanes" != 4 ]; then
      latency="$(field "$log" latency_ns p50)/$(field "$log" latency_ns p999)"
      latency+="/$(field "$log" latency_ns max)"
      note "link of the $what (no target): payload $(field "$log" payload payload) of" \
        "$(field "$log" payload of) capacity, latency p50/p999/max $latency ns," \
        "$(field "$log" flags truncated) truncated, $(field "$log" flags untagged) without a tag"
    fi
  done
fi

# MATRIX MODEL AGAINST THE RTL CHIP
# The RTL chip runs hold every column token against the clock at which the matrix model of
# the link bench would have sent it. At 8 x 8 the model may never be the earlier. The 48-core
# column sets the delay of the full-size link runs, raised by its largest lateness. The model
# then repeats each design-point RTL run with its size, segments, seeds and trigger counts,
# so that latency and load can be compared.
needed=""
link_ready=1
if [[ $sections == *" link "* ]]; then
  for size in $top_sizes; do
    build link "_$size" tb_perf_link "" -GCORE_ROWS="${size%x*}" -GCORE_COLS="${size#*x}" ||
      link_ready=0
  done
fi
if [[ $sections == *" link "* ]] && [ "$link_ready" = 1 ]; then
  declare -A model_parts
  for size in $top_sizes; do
    rm -f "$out/link/model_$size".log "$out/link/model_$size".seg*.log
    IFS=, read -r -a seeds <<<"$(field "$out/top/design_$size.log" segments seeds)"
    IFS=, read -r -a counts <<<"$(field "$out/top/design_$size.log" segments triggers)"
    parts=()
    for index in "${!seeds[@]}"; do
      log=$out/link/model_$size.seg${seeds[index]}.log
      run link "_$size" "${seeds[index]}" "$log" +triggers="${counts[index]}" &
      parts+=("${seeds[index]}:$log")
    done
    model_parts[$size]="${parts[*]}"
  done
  wait
  for size in $top_sizes; do
    rtl=$out/top/design_$size.log
    model_log=$out/link/model_$size.log
    read -r -a parts <<<"${model_parts[$size]}"
    if [ "${#parts[@]}" -eq 0 ]; then
      echo "FAIL no RTL segments to repeat" >"$model_log"
    else
      for part in "${parts[@]}"; do
        finished "${part#*:}" || report "model segment ${part#*"$out"/} did not complete: MISS"
      done
      python3 "$root/scripts/perf_merge.py" "$model_log" "${parts[@]}"
    fi
    latest=$(field "$rtl" column_model latest)
    delay=$(field "$rtl" column_model delay)
    line="column tokens of the RTL chip, $size cores, against the link model (first word"
    line+=" $delay clocks after the broadcast): $(field "$rtl" column_model late) of"
    line+=" $(field "$rtl" column_model tokens) later, the latest by $latest clocks,"
    line+=" $(field "$rtl" column_stalls column_stalls) column stall clocks"
    if [ "${size%x*}" = 48 ]; then
      note "$line, which set the delay of the full-size link runs"
      needed=$(python3 -c "print($delay + max($latest, 0))" 2>/dev/null)
    else
      report "$line: $(verdict "$latest <= 0")"
    fi
    if finished "$model_log"; then
      figures=()
      for log in "$rtl" "$model_log"; do
        figures+=("$(field "$log" latency_ns p50)/$(field "$log" latency_ns p999)")
        figures[-1]+="/$(field "$log" latency_ns max) ns, $(field "$log" payload payload)"
      done
      note "latency p50/p999/max and payload of the $size chip, $(field "$rtl" top triggers)" \
        "triggers in $(field "$model_log" segments segments) segments (seeds" \
        "$(field "$model_log" segments seeds)) (no target): RTL ${figures[0]}," \
        "model ${figures[1]}"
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
    report "payload at the design point: $payload of four-lane capacity, $truncated" \
      "truncated, $count triggers:" \
      "$(verdict "$payload <= 0.75 and $truncated == 0 and $count >= 20000")"
    report "99.9th-percentile trigger-to-last-word latency: $p999 ns over $count triggers," \
      "column delay $used clocks: $(verdict "$p999 < 4000 and $count >= 20000")"
  else
    report "link run at the design point did not complete: MISS"
  fi
  log=$out/link/raised.log
  if finished "$log"; then
    empty=$(field "$log" records empty)
    count=$(field "$log" link triggers)
    report "1.5 x design rate at the periphery: every event complete, $empty without a tag," \
      "$(field "$log" records truncated) truncated, payload $(field "$log" payload payload)," \
      "$count triggers: $(verdict "$empty == 0 and $count >= 20000")"
  else
    report "link run at 1.5 x design rate did not complete or lost data: MISS"
  fi
fi

printf '%s\n' "${summary[@]}"
exit $failed
