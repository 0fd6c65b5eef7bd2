#!/usr/bin/env bash
# Prove a surviving mutant equivalent: apply its row to a copy under build/eqy/<id>/ and run eqy.
# Usage: dv/mutants/eqy/run.sh TABLE ID...
set -euo pipefail
cd "$(dirname "$0")/../../.."
table=$1
shift
# Each proof runs in the background, and the script fails if any of them fails.
prove() {
  local id=$1
  local row file line new
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "FAIL eqy $id: no row in $table"
    return 1
  fi
  IFS=$'\t' read -r _id _unit file line _kind _operator old new _test <<<"$row"
  if [ "$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')" != "$old" ]; then
    echo "FAIL eqy $id: $file:$line no longer holds the drawn text"
    return 1
  fi

  # mutated copy, same edit as the mutant runner
  local work=build/eqy/$id
  rm -rf "$work"
  mkdir -p "$work/$(dirname "$file")"
  cp "$file" "$work/$file"
  python3 - "$work/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  if cmp -s "$file" "$work/$file"; then
    echo "FAIL eqy $id: the row changes nothing"
    return 1
  fi

  # one proof per build size of the catching test (ID-SIZE.eqy), or a single ID.eqy
  local config size log proofs=0 status=0
  for config in "dv/mutants/eqy/$id.eqy" "dv/mutants/eqy/$id"-*.eqy; do
    [ -f "$config" ] || continue
    proofs=$((proofs + 1))
    size=$(basename "$config" .eqy)
    size=${size#"$id"}
    size=${size#-}
    log=$work/eqy${size:+-$size}.log
    if timeout 2400 eqy -f -j "${EQY_JOBS:-2}" -d "$work/proof${size:+-$size}" "$config" >"$log" 2>&1 &&
      grep -q "Successfully proved designs equivalent" "$log"; then
      echo "PASS eqy $id${size:+ $size}: equivalent"
    else
      tail -20 "$log"
      echo "FAIL eqy $id${size:+ $size}: not proved, see $log"
      status=1
    fi
  done
  if [ "$proofs" -eq 0 ]; then
    echo "FAIL eqy $id: no proof in dv/mutants/eqy"
    return 1
  fi
  return $status
}

mkdir -p build/eqy
ids=("$@")
pids=()
for id in "${ids[@]}"; do
  prove "$id" >"build/eqy/$id.out" 2>&1 &
  pids+=("$!")
done

status=0
for index in "${!pids[@]}"; do
  wait "${pids[$index]}" || status=1
  cat "build/eqy/${ids[$index]}.out"
done
exit $status
