#!/usr/bin/env bash
# Apply each mutant of the enabled units to a copy of the tree and run its catching test.
# Usage: mutants_run.sh TABLE WAIVERS UNIT...
set -euo pipefail
cd "$(dirname "$0")/.."
table=$1
waivers=$2
shift 2
units=" $* "
name=$(basename "$table" .tsv)
work=build/mutants/$name
mkdir -p "$work"
jobs=${MUTANT_JOBS:-$(nproc)}

run_one() {
  local id=$1 file=$2 line=$3 new=$4 test=$5
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv scripts include formal "$copy"/
  python3 - "$copy/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  local log=$copy/run.log verdict status=0 failures own
  # shellcheck disable=SC2086
  # A mutant that hangs the design meets the cycle watchdog in every run of its test, so
  # tests that honour STOP_ON_FAIL end at their first failure.
  timeout 1800 make -C "$copy" $test BUILD=build JOBS=1 STOP_ON_FAIL=1 >"$log" 2>&1 || status=$?
  failures=$(grep -E "FAIL|Assertion failed|watchdog" "$log" | grep -v -E "echo|: build$" || true)
  own=$(grep -v ": see " <<<"$failures" || true)

  # A wall-clock time-out is no kill, unless a testbench had already failed on its own.
  if [ "$status" -eq 0 ]; then
    verdict="SURVIVED ($test)"
  elif { [ "$status" -eq 124 ] || grep -q "^TIMEOUT " "$log"; } && [ -z "$own" ]; then
    verdict="ERROR, wall-clock time-out ($test), see $log"
  elif [ -n "$failures" ]; then
    verdict="KILLED ($test)"
  else
    verdict="ERROR, no test verdict ($test), see $log"
  fi
  # Only the log is kept: a copy with its simulator build takes about half a gigabyte.
  find "$copy" -mindepth 1 -maxdepth 1 ! -name run.log -exec rm -rf {} +
  echo "$id $verdict"
}
export -f run_one
export work

results=$work/results.txt
: >"$results"
while IFS=$'\t' read -r id unit file line _kind _operator old new test; do
  [[ $id == M* ]] || continue
  [[ $units == *" $unit "* ]] || continue
  if [ "$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')" != "$old" ]; then
    echo "$id ERROR, line $file:$line no longer holds the drawn text" >>"$results"
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$new" "$test"
done <"$table" | xargs -0 -r -n 5 -P "$jobs" bash -c 'run_one "$@"' _ >>"$results"

sort "$results"

# Waivers count only for rows of this table, and at most two are allowed.
waived=0
while IFS=$'\t' read -r id _reason; do
  if awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$table"; then
    waived=$((waived + 1))
  fi
done < <(grep -E "^M[0-9]+" "$waivers" || true)
survived=$(grep -c SURVIVED "$results" || true)
errors=$(grep -c ERROR "$results" || true)
killed=$(grep -c KILLED "$results" || true)
unwaived=0
while read -r id _rest; do
  grep -q -P "^$id\t" "$waivers" || unwaived=$((unwaived + 1))
done < <(grep SURVIVED "$results" || true)
echo "mutants $name: $killed killed, $survived survived ($waived waived, $unwaived not), $errors without verdict"
if [ "$waived" -gt 2 ]; then
  echo "FAIL mutants $name: $waived rows waived, at most 2 allowed"
  exit 1
fi
[ "$errors" -eq 0 ] && [ "$unwaived" -eq 0 ]
