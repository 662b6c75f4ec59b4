#!/usr/bin/env bash
# Run every proof of dv/formal a few at a time and print one line a proof.
# Usage: run.sh OUT_DIR JOBS TIMEOUT_SECONDS
set -u

out=$1
jobs=${2:-2}
limit=${3:-300}

cd "$(dirname "$0")"
mkdir -p "$out"

if ! command -v sby >/dev/null || ! command -v yosys >/dev/null; then
  echo "formal: FAIL, sby or yosys not found"
  exit 1
fi

# one entry a task, or a file's name where it has no tasks
entries=()
for file in *.sby; do
  if ! tasks=$(sby --dumptasks "$file"); then
    echo "formal: FAIL, cannot read $file"
    exit 1
  fi
  if [ -z "$tasks" ]; then
    entries+=("$file:${file%.sby}:")
  else
    for task in $tasks; do
      entries+=("$file:$task:$task")
    done
  fi
done

prove() {
  local file=${1%%:*}
  local rest=${1#*:}
  local name=${rest%%:*}
  local task=${rest#*:}
  rm -rf "$OUT/$name" "$OUT/$name.rc"
  timeout "$LIMIT" sby -f "$file" -d "$OUT/$name" $task >"$OUT/$name.log" 2>&1
  echo $? >"$OUT/$name.rc"
}
export -f prove
export OUT=$out LIMIT=$limit

printf '%s\n' "${entries[@]}" | xargs -P "$jobs" -I{} bash -c 'prove "$1"' _ {}

# a proof passes only on its own PASS status; a time-out, error or undecided
# induction is a failure
passed=0
failed=0
for entry in "${entries[@]}"; do
  rest=${entry#*:}
  name=${rest%%:*}
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo missing)
  status=$(awk '{print $1}' "$out/$name/status" 2>/dev/null)
  config="$out/$name/config.sby"
  mode=$(awk '$1 == "mode" {print $2}' "$config" 2>/dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "$config" 2>/dev/null)
  engine=$(awk '/^\[engines\]/ {e = 1; next} /^\[/ {e = 0} e && NF {print $1, $2; exit}' "$config" 2>/dev/null)
  if [ "$rc" = "124" ]; then
    result="FAIL time-out after ${limit} s"
  elif [ "$rc" = "0" ] && [ "$status" = "PASS" ]; then
    if [ "$mode" = "prove" ]; then
      if [ "$engine" = "abc pdr" ]; then
        result="PASS unbounded (abc pdr)"
      else
        result="PASS unbounded ($engine, k-induction depth ${depth:-20})"
      fi
    else
      result="PASS depth ${depth:-20} ($engine)"
    fi
  else
    result="FAIL ${status:-no status} (sby exit $rc, see $out/$name.log)"
  fi
  case $result in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf 'formal: %-16s %s\n' "$name" "$result"
done

echo "formal: ${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
