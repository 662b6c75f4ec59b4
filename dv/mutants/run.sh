#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the committed tree and runs its
# catching test there. A mutant is killed when the test fails; a build error
# or a wall-clock time-out is reported as such and is not a kill. A mutant with
# a folder under dv/mutants/proofs/ is first proved equivalent to the committed
# design there, and is reported EQUIVALENT only when that proof passes.
# usage: run.sh [ID...]   (default: every row)
# A test whose make target only groups other test targets is run one of them
# at a time, and stops at the first that fails, which is when the group would
# fail too. A shorter test named for the mutant in first.tsv runs ahead of the
# row's test, and the row's test runs only when that one passes. The copies
# are built at -O1.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
table=dv/mutants/mutants.tsv
first=dv/mutants/first.tsv
work=$root/build/mutants
limit=${MUTANT_TIMEOUT:-1800}
cores=$(nproc)
jobs=${MUTANT_JOBS:-${JOBS:-$cores}}
build_jobs=${MUTANT_BUILD_JOBS:-1}
mkdir -p "$work"
# the copies are built without coverage and leave no coverage data
unset RPK_COVERAGE_DIR
# the unit, sequencer and top-level harnesses stop at their first failed
# check, which decides the kill; a survivor still runs every case
export RPK_FIRST_FAIL=1

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
fi

# objects are shared between the copies of one run only
rm -rf "$work/objcache"
mkdir -p "$work/objcache"
export OBJCACHE=$root/dv/mutants/objcache.sh
export OBJCACHE_DIR=$work/objcache

# the group targets and their members, read from the make database once
groups=$work/groups.txt
make --no-print-directory -pRrq 2>/dev/null |
  awk -F': *' '/^test-[a-z0-9-]+: *test-/ && $0 !~ /%/ {print $1 "\t" $2}' >"$groups"

step_failed() {
  local log=$1
  if grep -q 'MUTANT-BUILD-ERROR\|%Error' "$log" && ! grep -q 'FAIL\|Assertion\|mismatch\|watchdog' "$log"; then
    echo BUILD-ERROR
  else
    echo KILLED
  fi
}

run_one() {
  local id=$1 row file line old new test copy rc start deadline left step steps hint outcome timed_out
  start=$(date +%s)
  row=$(grep -P "^$id\t" "$table")
  file=$(echo "$row" | cut -f2)
  line=$(echo "$row" | cut -f3)
  old=$(echo "$row" | cut -f7)
  new=$(echo "$row" | cut -f8)
  test=$(echo "$row" | cut -f9)
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git -C "$root" archive HEAD | tar -x -C "$copy"
  if [ -d "$copy/dv/mutants/proofs/$id" ]; then
    mkdir -p "$copy/build/gold"
    git -C "$root" archive HEAD | tar -x -C "$copy/build/gold"
  fi
  # the line is found by its text, nearest to where it was drawn, so edits
  # elsewhere in the file do not lose it
  line=$(OLD="$old" LINE="$line" perl -ne '
    BEGIN { $best = 0; $gap = 1e9 }
    s/^\s+//; s/\s+$//;
    if ($_ eq $ENV{OLD}) { $d = abs($. - $ENV{LINE}); if ($d < $gap) { $gap = $d; $best = $. } }
    END { print $best }' "$copy/$file")
  if [ "$line" = 0 ]; then
    echo "$id LINE-GONE $file"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { my ($o, $n) = ($ENV{OLD}, $ENV{NEW}); s/\Q$o\E/$n/ }' "$copy/$file"
  # a mutant with a proof folder is equivalent only while its proof passes
  if [ -d "$copy/dv/mutants/proofs/$id" ]; then
    if "$copy/dv/mutants/proofs/prove.sh" "$id" "$copy/build/gold" "$copy" "$copy/build/proof" \
      >"$copy/proof.log" 2>&1; then
      echo "$id EQUIVALENT $test"
      echo "$id $(($(date +%s) - start)) proof" >>"$work/seconds.txt"
      return
    fi
  fi

  steps=$(awk -F'\t' -v t="$test" '$1 == t {print $2}' "$groups")
  [ -n "$steps" ] || steps=$test
  hint=$(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$first")
  if [ -n "$hint" ]; then
    steps="$hint $(tr ' ' '\n' <<<"$steps" | grep -vx "$hint" | tr '\n' ' ')"
  fi

  deadline=$((start + limit))
  outcome=SURVIVED
  timed_out=0
  : >"$copy/log"
  for step in $steps; do
    left=$((deadline - $(date +%s)))
    if [ "$left" -le 0 ]; then
      timed_out=1
      break
    fi
    echo "== $step" >>"$copy/log"
    OBJCACHE_ROOT=$copy timeout "$left" make --no-print-directory -C "$copy" "$step" BUILD="$copy/build" \
      JOBS="$build_jobs" COVERAGE= SIM_OPT=-O1 >"$copy/step.log" 2>&1
    rc=$?
    cat "$copy/step.log" >>"$copy/log"
    if [ $rc -eq 124 ]; then
      timed_out=1
    elif [ $rc -ne 0 ]; then
      outcome=$(step_failed "$copy/step.log")
      break
    fi
  done
  if [ "$outcome" = SURVIVED ] && [ "$timed_out" = 1 ]; then
    outcome=TIMEOUT
  fi
  echo "$id $outcome $test"
  echo "$id $(($(date +%s) - start)) $step" >>"$work/seconds.txt"
}
export -f run_one step_failed
export table first work limit groups build_jobs

# longest first: the rows of the top-level model, the grouped tests, the
# proofs, the sequencer's rows, then the rest in table order. Only the first
# row of each model starts in that order and the others follow all first
# rows, so a row never holds a slot while it waits for its model's shared
# objects.
order() {
  local id test weight model
  for id in "${ids[@]}"; do
    test=$(grep -P "^$id\t" "$table" | cut -f9)
    weight=1
    model=$test
    [ "$test" = test-expseq ] && weight=2
    [ -d "dv/mutants/proofs/$id" ] && weight=3 && model=$id
    grep -q "^$test	" "$groups" && weight=4
    case $test in test-top-*) weight=5 model=top ;; esac
    echo "$weight $id $model"
  done | sort -s -k1,1nr | awk '{ if (seen[$3]++) later[n++] = $2; else print $2 }
    END { for (i = 0; i < n; i++) print later[i] }'
}

: >"$work/seconds.txt"
# each row's wall and CPU seconds, its compilers and provers included
: >"$work/cpu.txt"
order | xargs -P "$jobs" -I{} /usr/bin/time -a -o "$work/cpu.txt" -f "{} %e %U %S" bash -c 'run_one {}' |
  sort | tee "$work/summary.txt"
killed=$(grep -c ' KILLED ' "$work/summary.txt")
equivalent=$(grep -c ' EQUIVALENT ' "$work/summary.txt")
total=$(grep -c . "$work/summary.txt")
echo "$killed of $total mutants killed, $equivalent proved equivalent"
awk '{cpu += $3 + $4} END {printf "rows took %d CPU-seconds\n", cpu}' "$work/cpu.txt"
echo "largest rows (id, wall s, CPU s):"
awk '{printf "%s %d %d\n", $1, $2, $3 + $4}' "$work/cpu.txt" | sort -k3,3nr | head -n 5
# every other outcome fails the run unless its id is waived with a reason
open=0
while read -r id outcome rest; do
  case $outcome in
    KILLED | EQUIVALENT) ;;
    *)
      if grep -q "^$id[[:space:]]" dv/mutants/waivers.txt 2>/dev/null; then
        echo "$id $outcome waived: $(grep "^$id[[:space:]]" dv/mutants/waivers.txt | cut -f2-)"
      else
        open=$((open + 1))
      fi
      ;;
  esac
done <"$work/summary.txt"
echo "$open mutants neither killed, proved equivalent nor waived"
[ "$open" -eq 0 ]
