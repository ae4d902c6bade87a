#!/usr/bin/env bash
# Usage: scripts/perf.sh [--quick]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export OMR_ROOT=$root
out=$root/build/perf
mkdir -p "$out"

triggers=20000
region_crossings=60000
if [ "${1:-}" = "--quick" ]; then
  triggers=2000
  region_crossings=6000
fi

failed=0
summary=()

report() {
  summary+=("make perf: $1")
  case "$1" in
  *": PASS") ;;
  *) failed=1 ;;
  esac
}

build() {
  local name=$1 top=$2
  shift 2
  mkdir -p "$out/$name"
  "$root/scripts/flatten_list.sh" "$root/dv/perf/$name.f" >"$out/$name/files.f"
  verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -j "$(nproc)" --Mdir "$out/$name/obj" --top-module "$top" \
    -f "$out/$name/files.f" "$@" >"$out/$name/build.log" 2>&1 || {
    tail -n 20 "$out/$name/build.log"
    report "build of $name failed: MISS"
    return 1
  }
}

# Assertions may not stop a run, so that its figures are still printed, but
# each failed one is reported as a miss.
run() {
  local name=$1 log=$2 failures
  shift 2
  (cd "$out/$name" && timeout 14400 "./obj/Vtb_perf_$name" +verilator+rand+reset+2 \
    +verilator+seed+1 +verilator+error+limit+1000000 "$@" >"$log" 2>&1)
  failures=$(grep -c "Assertion failed" "$log")
  if [ "$failures" -ne 0 ]; then
    report "$(basename "$log") run: $failures assertion failures, first: $(grep -m 1 -o "Assertion failed in [^:]*" "$log"): MISS"
  fi
  if grep -q -E "^%Fatal|FAIL" "$log" || ! grep -q "^TEST PASSED" "$log"; then
    grep -m 10 -E "FAIL|%Fatal" "$log"
    return 1
  fi
}

field() {
  awk -v tag="$2" -v key="$3" '$1 == "perf" && $2 == tag {
    for (i = 2; i < NF; i++) if ($i == key) { print $(i + 1); exit }
  }' "$1"
}

# REGION OVERFLOW AGAINST THE LOSS MODEL
if build region tb_perf_region; then
  if run region "$out/region/rate1000.log" +rate_milli=1000 +crossings=$((region_crossings / 10)); then
    if rates=$(python3 "$root/scripts/loss_model.py" choose "$out/region/rate1000.log"); then
      logs=()
      for rate in $rates; do
        run region "$out/region/rate$rate.log" +rate_milli="$rate" +crossings="$region_crossings" &
        logs+=("$out/region/rate$rate.log")
      done
      wait
      while IFS= read -r line; do
        report "$line"
      done < <(python3 "$root/scripts/loss_model.py" compare "${logs[@]}")
      for log in "${logs[@]}"; do
        grep -q "^TEST PASSED" "$log" || report "region run $log did not complete: MISS"
      done
    else
      report "loss model found no three rates: MISS"
    fi
  else
    report "region run at the design rate did not complete: MISS"
  fi
fi

# INEFFICIENCY
if build buffer tb_perf_buffer; then
  log=$out/buffer/design.log
  if run buffer "$log" +triggers="$triggers"; then
    value=$(field "$log" inefficiency inefficiency)
    count=$(field "$log" buffer triggers)
    verdict=$(python3 -c "print('PASS' if $value < 0.001 and $count >= 20000 else 'MISS')")
    report "inefficiency at the design point: $value over $count triggers (region model): $verdict"
  else
    report "inefficiency run did not complete: MISS"
  fi
fi

# RTL COLUMN READOUT
if build column tb_perf_column -GCORE_ROWS=4; then
  log=$out/column/design.log
  if run column "$log" +triggers=$((triggers / 10)); then
    hits=$(field "$log" hits hits)
    missing=$(field "$log" hits missing)
    extra=$(field "$log" hits extra)
    verdict=$([ "$missing" -eq 0 ] && [ "$extra" -eq 0 ] && echo PASS || echo MISS)
    report "RTL column of 4 cores, $((triggers / 10)) triggers: $missing of $hits hits missing, $extra extra: $verdict"
  else
    report "RTL column run did not complete: MISS"
  fi
fi

# LINK LOAD AND LATENCY
if build link tb_perf_link; then
  log=$out/link/design.log
  if run link "$log" +triggers="$triggers" +rate_milli=1000; then
    payload=$(field "$log" payload payload)
    truncated=$(field "$log" records truncated)
    p999=$(field "$log" latency_ns p999)
    count=$(field "$log" link triggers)
    verdict=$(python3 -c "print('PASS' if $payload <= 0.75 and $truncated == 0 and $count >= 20000 else 'MISS')")
    report "payload at the design point: $payload of four-lane capacity, $truncated truncated, $count triggers: $verdict"
    verdict=$(python3 -c "print('PASS' if $p999 < 4000 and $count >= 20000 else 'MISS')")
    report "99.9th-percentile trigger-to-last-word latency: $p999 ns over $count triggers: $verdict"
  else
    report "link run at the design point did not complete: MISS"
  fi
  log=$out/link/raised.log
  if run link "$log" +triggers="$triggers" +rate_milli=1500; then
    empty=$(field "$log" records empty)
    payload=$(field "$log" payload payload)
    count=$(field "$log" link triggers)
    verdict=$(python3 -c "print('PASS' if $empty == 0 and $count >= 20000 else 'MISS')")
    report "1.5 x design rate: every event complete, $empty without a tag, payload $payload, $count triggers: $verdict"
  else
    report "link run at 1.5 x design rate did not complete or lost data: MISS"
  fi
fi

printf '%s\n' "${summary[@]}"
exit $failed
