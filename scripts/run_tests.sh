#!/usr/bin/env bash
# Run every test under dv/tests in parallel and print the summary line.
# Tests named in the known-issues list may fail without failing the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${TEST_JOBS:-$(nproc)}
# Several builds run at once, so each gets two compile jobs unless told.
export OMR_BUILD_JOBS=${OMR_BUILD_JOBS:-2}
results=$root/build/tests/results
rm -rf "$results"
mkdir -p "$results"
[ "${OMR_COVERAGE:-0}" = 1 ] && touch "$results/coverage_run"
known=$(grep -oP '^- Test ``\K[a-z0-9_]+' "$root/doc/known_issues.rst" 2>/dev/null || true)
# Top-level tests share one build per parameter set. They start first, one
# test of every set ahead of the rest, so the builds run side by side. The
# long tests at 192 x 224 need longer than CI allows and run in make test-top.
# A short run at that size stays in make test and starts ahead of every other
# test, because its build is the longest.
top_only="top_large top_large_event"
top_first="top_large_short"
all_tests=$(cd "$root/dv/tests" && ls -d */ | tr -d /)
top_order() {
  local name flags seen="" first="" rest=""
  for name in "$@"; do
    flags=$(cat "$root/dv/tests/$name/"{vflags,files.f,top} 2>/dev/null | tr '\n' ' ')
    if printf '%s\n' "$seen" | grep -qxF -- "$flags"; then
      # the longest runs, which raise their wall-clock limit, go first
      if [ -f "$root/dv/tests/$name/wall_limit" ]; then
        rest="$name $rest"
      else
        rest="$rest $name"
      fi
    else
      seen="$seen"$'\n'"$flags"
      first="$first $name"
    fi
  done
  echo $first $rest
}
if [ "${TOP_TESTS:-0}" = 1 ]; then
  tests=${TESTS:-$top_only}
else
  top_ci=$(echo "$all_tests" | grep '^top_' | grep -vxF -f <(printf '%s\n' $top_only $top_first))
  top_ci="$top_first $top_ci"
  tests=${TESTS:-$(top_order $top_ci; echo "$all_tests" | grep -v '^top_')}
fi

run_one() {
  local name=$1
  if "$root/scripts/run_test.sh" "$name" >"$results/$name.log" 2>&1; then
    echo pass >"$results/$name.status"
  else
    echo fail >"$results/$name.status"
  fi
  echo "$(cat "$results/$name.status") $name"
}
export -f run_one
export root results
echo "$tests" | tr ' ' '\n' | grep -v '^$' | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
known_failed=0
for name in $tests; do
  status=$(cat "$results/$name.status" 2>/dev/null || echo fail)
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
  elif echo "$known" | grep -qx "$name"; then
    known_failed=$((known_failed + 1))
    echo "known issue: $name failed"
    tail -n 5 "$results/$name.log"
  else
    failed=$((failed + 1))
    echo "FAILED: $name"
    tail -n 20 "$results/$name.log"
  fi
done
# The ten longest tests, build (or wait for a shared build) plus run.
for name in $tests; do
  grep -h -oP '^seconds: build \K[0-9]+, run [0-9]+' "$results/$name.log" 2>/dev/null |
    awk -v name="$name" -F', run ' '{ print $1 + $2, $1, $2, name }'
done | sort -rn | head -n 10 | awk '{ printf "slowest: %s, build %s s, run %s s\n", $4, $2, $3 }'
echo "known issues failing: $known_failed"
echo "test: $passed passed, $((failed + known_failed)) failed"
[ "$failed" -eq 0 ]
