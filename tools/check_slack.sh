#!/usr/bin/env bash
# fails unless the synthesis log gives a worst setup slack of 0 or more, and at least one timed path from
# the reset port, each with a slack of 0 or more
set -euo pipefail
log=$1
top=$2
[[ -s $log ]] || { echo "check_slack: no log $log"; exit 1; }

awk -v top="$top" '
  /^worst slack / { worst = $3; seen_worst++ }
  $0 == "reset paths of " top { in_reset = 1; next }
  in_reset && /^Endpoint / {
    value = $0
    sub(/.*, slack /, "", value)
    sub(/,.*/, "", value)
    if (value !~ /^-?[0-9]+(\.[0-9]+)?$/) { print "check_slack: unparsed line: " $0; bad = 1; next }
    resets++
    if (value + 0 < 0) { print "check_slack: reset path misses: " $0; bad = 1 }
    if (resets == 1) reset_worst = value
    next
  }
  in_reset && !/^Endpoint / { in_reset = 0 }
  END {
    if (seen_worst != 1) { print "check_slack: " seen_worst + 0 " worst slack lines, 1 expected"; exit 1 }
    if (worst !~ /^-?[0-9]+(\.[0-9]+)?$/) { print "check_slack: unparsed worst slack " worst; exit 1 }
    if (resets == 0) { print "check_slack: no timed path from the reset port"; exit 1 }
    printf "check_slack: worst slack %s ps, reset %s ps over %d paths\n", worst, reset_worst, resets
    if (worst + 0 < 0) { print "check_slack: FAIL, negative slack"; exit 1 }
    if (bad) exit 1
  }
' "$log"
