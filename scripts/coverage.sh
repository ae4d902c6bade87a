#!/usr/bin/env bash
# Merge the coverage of the last make test and check line, branch and cover
# points. Line and branch figures count RTL files only, cover points count
# every file. Exclusions and their reasons are in dv/coverage/exclusions.vlt.
# A figure below its goal fails unless the known-issues list names it as
# "- Coverage ``kind``:" with its reason.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
results=$root/build/tests/results
out=$root/build/coverage
line_goal=90
branch_goal=90
rm -rf "$out"
mkdir -p "$out"

if [ ! -f "$results/coverage_run" ]; then
  echo "coverage: FAILED (no coverage data; make test runs the tests with coverage)"
  exit 1
fi
data=()
for status in "$results"/*.status; do
  name=$(basename "$status" .status)
  file=$root/build/tests/$name/coverage.dat
  if [ -f "$file" ]; then
    data+=("$file")
  else
    echo "coverage: no data from $name"
  fi
done
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: FAILED (no coverage files)"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 || {
  echo "coverage: FAILED (merge)"
  exit 1
}

# A point counts as hit when any test hit it, so the hierarchy and the
# parameter suffix of the module name are dropped before a second merge.
sed -E "s/\x01h\x02[^\x01']*//; s/(\x01page\x02v_[a-z]+\/[A-Za-z0-9_]*[A-Za-z0-9])__[^\x01']*/\1/" \
  "$out/merged.dat" >"$out/points.dat"
verilator_coverage --write "$out/merged.dat" "$out/points.dat" >>"$out/merge.log" 2>&1 || {
  echo "coverage: FAILED (merge of points)"
  exit 1
}
grep -a -v "^C '" "$out/merged.dat" >"$out/rtl.dat"
grep -a "^C '" "$out/merged.dat" | grep -a "/rtl/" >>"$out/rtl.dat"

status=0
summary() {
  local kind=$1 goal=$2 data=$3 line percent
  verilator_coverage --filter-type "$kind" --annotate "$out/$kind" "$data" >"$out/$kind.log" 2>&1
  line=$(grep "lines with all attached points covered" "$out/$kind.log")
  percent=$(echo "$line" | grep -oP '[0-9.]+(?=%)')
  if [ -z "$percent" ]; then
    echo "coverage $kind: FAILED (no summary)"
    status=1
  elif python3 -c "import sys; sys.exit(0 if $percent >= $goal else 1)"; then
    echo "coverage $kind: ${line##*: } (goal $goal%)"
  elif grep -q "^- Coverage \`\`$kind\`\`:" "$root/doc/known_issues.rst"; then
    echo "coverage $kind: ${line##*: } below $goal%: known issue"
  else
    echo "coverage $kind: ${line##*: } below $goal%: FAILED"
    status=1
  fi
}
summary line "$line_goal" "$out/rtl.dat"
summary branch "$branch_goal" "$out/rtl.dat"
summary user 100 "$out/merged.dat"
echo "coverage: ${#data[@]} tests merged, uncovered lines marked %00 under build/coverage"
exit $status
