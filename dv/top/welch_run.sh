#!/usr/bin/env bash
# Runs a fixed-versus-random campaign as parallel shards of one job order and
# computes Welch's t over the union of their traces.
# usage: welch_run.sh BINARY FOLDER JOBS SHARDS SEED below|above|any
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
bin=$1
out=$2
jobs=$3
shards=$4
seed=$5
expect=$6
rm -rf "$out"
mkdir -p "$out"

# every shard starts from the random register state of the campaign seed, because
# under some other seeds the span and zeroize checkers read state they never reset
pids=()
for ((k = 0; k < shards; k++)); do
  first=$((jobs * k / shards))
  next=$((jobs * (k + 1) / shards))
  "$bin" +test=welch +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
    +welch-jobs="$jobs" +welch-first="$first" +welch-count=$((next - first)) +welch-out="$out/shard-$k.txt" \
    >"$out/shard-$k.log" 2>&1 &
  pids+=($!)
done

failed=0
for k in "${!pids[@]}"; do
  if ! wait "${pids[$k]}"; then
    echo "shard $k failed, the end of $out/shard-$k.log:"
    tail -n 20 "$out/shard-$k.log"
    failed=1
  fi
done

python3 "$root/dv/top/welch_t.py" --expect "$expect" "$out"/shard-*.txt | tee "$out/analysis.txt"
status=${PIPESTATUS[0]}
[ "$failed" -eq 0 ] && [ "$status" -eq 0 ]
