#!/usr/bin/env bash
# Runs each named make target as one test, several at a time. Binaries that
# more than one target shares are built first, so no two targets build the
# same file. A target listed in dv/known_failures.txt may fail without
# failing the run; it is still run and reported.
set -u
cd "$(dirname "$0")/.."
known_file=dv/known_failures.txt
jobs=${TEST_JOBS:-$(nproc)}
logs=build/logs
mkdir -p "$logs"
if [ $# -eq 0 ]; then
  echo "no tests were named"
  echo "0 passed, 1 failed"
  exit 1
fi

# shared binaries; a failure here shows again in each target that needs them
make --no-print-directory -k -j "$jobs" test-prereqs >"$logs/prereqs.log" 2>&1

run_one() {
  local target=$1 start rc
  start=$(date +%s)
  make --no-print-directory "$target" >"build/logs/$target.log" 2>&1
  rc=$?
  echo "$rc $(( $(date +%s) - start ))" >"build/logs/$target.rc"
}
export -f run_one
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
known=0
for target in "$@"; do
  log=$logs/$target.log
  read -r rc seconds <"$logs/$target.rc" 2>/dev/null || { rc=1; seconds=0; }
  if [ "$rc" -eq 0 ]; then
    echo "PASS $target (${seconds} s)"
    passed=$((passed + 1))
  elif grep -qx "$target" "$known_file" 2>/dev/null; then
    echo "KNOWN-FAIL $target (listed in README known issues)"
    tail -n 5 "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    echo "FAIL $target (${seconds} s)"
    tail -n 30 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
