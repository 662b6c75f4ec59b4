#!/usr/bin/env bash
# Proves a mutant equivalent to the design it was made from with eqy. The
# proof folder holds ID.eqy, whose scripts read the committed design from
# gold/ and the mutant from gate/, both relative to the folder eqy runs in.
# Only eqy's own PASS passes; a failed, undecided or timed-out run does not.
# usage: prove.sh ID GOLD_TREE GATE_TREE WORK
set -uo pipefail
id=$1
here=$(cd "$(dirname "$0")" && pwd)
config=$here/$id/$id.eqy
gold=$(cd "$2" && pwd)
gate=$(cd "$3" && pwd)
mkdir -p "$4"
work=$(cd "$4" && pwd)
limit=${PROOF_TIMEOUT:-2400}
jobs=${PROOF_JOBS:-2}

if ! command -v eqy >/dev/null; then
  echo "eqy not found"
  exit 1
fi
if [ ! -f "$config" ]; then
  echo "$config is missing"
  exit 1
fi

ln -sfn "$gold" "$work/gold"
ln -sfn "$gate" "$work/gate"
cd "$work" || exit 1
timeout "$limit" eqy -f -j "$jobs" -d "$work/$id" "$config" >"$work/eqy.log" 2>&1
rc=$?
if [ "$rc" -eq 0 ] && [ -f "$work/$id/PASS" ]; then
  echo PASS
  exit 0
fi
if [ "$rc" -eq 124 ]; then
  echo "undecided: no verdict within $limit s"
else
  grep -m1 "Failed to prove\|Could not prove\|ERROR" "$work/eqy.log" || echo "eqy exit $rc, no PASS"
fi
exit 1
