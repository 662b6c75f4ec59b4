#!/usr/bin/env bash
# Runs each named make target as one test, several at a time. Binaries that
# more than one target shares are built first, so no two targets build the
# same file. A target named after --early needs none of them and starts at
# once, beside that build, and a target named after --late starts when all
# others have ended. Each target's runs write their coverage data into a
# folder of its own. A target listed in dv/known_failures.txt may fail
# without failing the run; it is still run and reported. Each target's wall
# and CPU seconds go into build/logs/TARGET.rc, and those of the shared
# binaries into build/logs/prereqs.cpu.
# usage: run_tests.sh [--early TARGET]... [--late TARGET]... TARGET...
set -u
cd "$(dirname "$0")/.."
known_file=dv/known_failures.txt
jobs=${TEST_JOBS:-$(nproc)}
logs=build/logs
mkdir -p "$logs"

early=()
late=()
while [ "${1:-}" = --early ] || [ "${1:-}" = --late ]; do
  [ $# -ge 2 ] || break
  if [ "$1" = --early ]; then early+=("$2"); else late+=("$2"); fi
  shift 2
done
targets=("$@")
if [ $((${#early[@]} + ${#late[@]} + ${#targets[@]})) -eq 0 ]; then
  echo "no tests were named"
  echo "0 passed, 1 failed"
  exit 1
fi

run_one() {
  local target=$1 start rc
  start=$(date +%s)
  RPK_COVERAGE_DIR=$PWD/build/coverage/data/$target
  export RPK_COVERAGE_DIR
  rm -rf "$RPK_COVERAGE_DIR"
  mkdir -p "$RPK_COVERAGE_DIR"
  /usr/bin/time -f "%U %S" -o "build/logs/$target.cpu" \
    make --no-print-directory "$target" >"build/logs/$target.log" 2>&1
  rc=$?
  read -r user system _ < <(tail -n 1 "build/logs/$target.cpu")
  echo "$rc $(( $(date +%s) - start )) $(awk -v u="${user:-0}" -v s="${system:-0}" 'BEGIN {printf "%d", u + s}')" \
    >"build/logs/$target.rc"
}
export -f run_one

# a target's time in the last run orders the queue, longest first, so that
# the long ones do not start last; a fresh clone takes the times of
# dv/test_seconds.txt, and new targets keep their place after them
order() {
  local target seconds
  for target in "$@"; do
    seconds=-1
    if [ -f "$logs/$target.rc" ]; then
      read -r _ seconds _ <"$logs/$target.rc"
    elif [ -f dv/test_seconds.txt ]; then
      seconds=$(awk -v t="$target" '$2 == t {print $1; exit}' dv/test_seconds.txt)
    fi
    echo "${seconds:--1} $target"
  done | sort -s -k1,1nr | cut -d' ' -f2
}
early_queue=$(order "${early[@]}")
queue=$(order "${targets[@]}")
for target in "${early[@]}" "${late[@]}" "${targets[@]}"; do rm -f "$logs/$target.rc"; done

early_pid=""
if [ -n "$early_queue" ]; then
  xargs -P "${#early[@]}" -I{} bash -c 'run_one {}' <<<"$early_queue" &
  early_pid=$!
fi

if [ -n "$queue" ]; then
  # shared binaries; a failure here shows again in each target that needs them
  /usr/bin/time -f "%e %U %S" -o "$logs/prereqs.cpu" \
    make --no-print-directory -k -j "$jobs" test-prereqs >"$logs/prereqs.log" 2>&1
  read -r wall user system _ < <(tail -n 1 "$logs/prereqs.cpu")
  echo "shared test models built in ${wall%.*} s with $(awk -v u="${user:-0}" -v s="${system:-0}" \
    'BEGIN {printf "%d", u + s}') s of CPU"
  xargs -P "$jobs" -I{} bash -c 'run_one {}' <<<"$queue"
fi
[ -n "$early_pid" ] && wait "$early_pid"
for target in "${late[@]}"; do run_one "$target"; done

passed=0
failed=0
known=0
total_cpu=0
for target in "${early[@]}" "${targets[@]}" "${late[@]}"; do
  log=$logs/$target.log
  read -r rc seconds cpu <"$logs/$target.rc" 2>/dev/null || { rc=1; seconds=0; cpu=0; }
  total_cpu=$((total_cpu + ${cpu:-0}))
  if [ "$rc" -eq 0 ]; then
    echo "PASS $target (${seconds} s, ${cpu:-0} s of CPU)"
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
echo "$total_cpu s of CPU in the targets, shared test models not counted"
echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
