#!/usr/bin/env bash
# Runs each named make target as one test. A target listed in
# dv/known_failures.txt may fail without failing the run; it is still run
# and reported.
set -u
cd "$(dirname "$0")/.."
known_file=dv/known_failures.txt
passed=0
failed=0
known=0
mkdir -p build/logs
for target in "$@"; do
  log=build/logs/$target.log
  if make --no-print-directory "$target" >"$log" 2>&1; then
    echo "PASS $target"
    passed=$((passed + 1))
  elif grep -qx "$target" "$known_file" 2>/dev/null; then
    echo "KNOWN-FAIL $target (listed in README known issues)"
    tail -n 5 "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    echo "FAIL $target"
    tail -n 30 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
if [ $# -eq 0 ]; then
  echo "no tests were named"
  failed=1
fi
echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
