#!/usr/bin/env bash
# Run every SymbiYosys task under formal/ and print one line per task.
# Arguments, if any, name the folders under formal/ to run. FORMAL_JOBS sets
# the tasks run at once, FORMAL_TIMEOUT the seconds per task.
# A task passes only when SymbiYosys reports PASS: a failed, undecided,
# timed-out or crashed task fails the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-3600}
build=$root/build/formal
results=$build/results
rm -rf "$results"
mkdir -p "$results"

run_one() {
  local sby=$1 task=$2
  local dir name work key start status seconds
  dir=$(dirname "$sby")
  name=$(basename "$sby" .sby)
  key=$(basename "$dir")_${name}${task:+_$task}
  work=$build/$(basename "$dir")/$name${task:+_$task}
  mkdir -p "$(dirname "$work")"
  start=$(date +%s)
  (cd "$dir" && timeout "$limit" sby -f -d "$work" "$name.sby" $task) >"$results/$key.log" 2>&1
  seconds=$(($(date +%s) - start))
  status=ERROR
  for outcome in PASS FAIL UNKNOWN TIMEOUT ERROR; do
    if [ -f "$work/$outcome" ]; then
      status=$outcome
      break
    fi
  done
  [ "$status" = UNKNOWN ] || [ "$status" = TIMEOUT ] && status=FAIL
  echo "$status" >"$results/$key.status"
  printf '%-5s %s %s (%d s)\n' "$status" "${sby#"$root"/}" "${task:-all}" "$seconds"
}
export -f run_one
export root build results limit

folders=("$@")
if [ ${#folders[@]} -eq 0 ]; then
  for path in "$root"/formal/*/; do
    folders+=("$(basename "$path")")
  done
fi

list=$results/tasks
: >"$list"
for folder in "${folders[@]}"; do
  for sby in "$root/formal/$folder"/*.sby; do
    [ -f "$sby" ] || continue
    tasks=$(cd "$(dirname "$sby")" && sby --dumptasks "$(basename "$sby")" 2>/dev/null)
    if [ -z "$tasks" ]; then
      echo "$sby" >>"$list"
    else
      for task in $tasks; do
        echo "$sby $task" >>"$list"
      done
    fi
  done
done

if [ ! -s "$list" ]; then
  echo "formal: no proofs found"
  exit 1
fi

xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "${1:-}"' <"$list"

passed=0
failed=0
while read -r sby task; do
  key=$(basename "$(dirname "$sby")")_$(basename "$sby" .sby)${task:+_$task}
  if [ "$(cat "$results/$key.status" 2>/dev/null)" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "see $results/$key.log"
  fi
done <"$list"
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
