#!/usr/bin/env bash
# Run every test under dv/tests in parallel and print the summary line.
# Tests named in the known-issues list may fail without failing the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${TEST_JOBS:-4}
results=$root/build/tests/results
rm -rf "$results"
mkdir -p "$results"
[ "${OMR_COVERAGE:-0}" = 1 ] && touch "$results/coverage_run"
known=$(grep -oP '^- Test ``\K[a-z0-9_]+' "$root/doc/known_issues.rst" 2>/dev/null || true)
# Top-level tests (top_*) build the whole 64 x 64 chip, about ten minutes each,
# so they run in make test-top and not here.
all_tests=$(cd "$root/dv/tests" && ls -d */ | tr -d /)
if [ "${TOP_TESTS:-0}" = 1 ]; then
  tests=${TESTS:-$(echo "$all_tests" | grep '^top_')}
else
  tests=${TESTS:-$(echo "$all_tests" | grep -v '^top_')}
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
echo "known issues failing: $known_failed"
echo "test: $passed passed, $((failed + known_failed)) failed"
[ "$failed" -eq 0 ]
