#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the committed tree and runs its
# catching test there. A mutant is killed when the test fails; a build error
# or a wall-clock time-out is reported as such and is not a kill. A mutant with
# a folder under dv/mutants/proofs/ is first proved equivalent to the committed
# design there, and is reported EQUIVALENT only when that proof passes.
# usage: run.sh [ID...]   (default: every row)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
table=dv/mutants/mutants.tsv
work=$root/build/mutants
limit=${MUTANT_TIMEOUT:-900}
mkdir -p "$work"

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
fi

run_one() {
  local id=$1 row file line old new test copy rc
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
      return
    fi
  fi
  timeout "$limit" make --no-print-directory -C "$copy" "$test" BUILD="$copy/build" >"$copy/log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "$id TIMEOUT $test"
  elif [ $rc -eq 0 ]; then
    echo "$id SURVIVED $test"
  elif grep -q 'MUTANT-BUILD-ERROR\|%Error' "$copy/log" && ! grep -q 'FAIL\|Assertion\|mismatch\|watchdog' "$copy/log"; then
    echo "$id BUILD-ERROR $test"
  else
    echo "$id KILLED $test"
  fi
}
export -f run_one
export table work limit

printf '%s\n' "${ids[@]}" | xargs -P "${MUTANT_JOBS:-$(nproc)}" -I{} bash -c 'run_one {}' | sort | tee "$work/summary.txt"
killed=$(grep -c ' KILLED ' "$work/summary.txt")
equivalent=$(grep -c ' EQUIVALENT ' "$work/summary.txt")
total=$(grep -c . "$work/summary.txt")
echo "$killed of $total mutants killed, $equivalent proved equivalent"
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
