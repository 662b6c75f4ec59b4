#!/usr/bin/env bash
# Writes dv/test_seconds.txt from the wall seconds of the last run's targets in
# build/logs, for dv/run_tests.sh to start the longest first in a fresh clone.
set -eu
cd "$(dirname "$0")/.."
out=dv/test_seconds.txt
{
  echo "# wall seconds of each target in its last run, written by dv/test_seconds.sh from build/logs"
  for rc in build/logs/*.rc; do
    [ -e "$rc" ] || continue
    read -r code seconds _ <"$rc"
    echo "$seconds $(basename "$rc" .rc)"
  done | sort -k1,1nr -k2,2
} >"$out.tmp"
mv "$out.tmp" "$out"
echo "$(grep -vc '^#' "$out") targets written to $out"
