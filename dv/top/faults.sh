#!/bin/bash
# runs the upsets of one seed in shards, then merges their lists; a shard takes either one group of job
# kinds or, with no groups named, every shards-th upset of the draw
set -u
binary=$1
out=$2
seed=$3
count=$4
read -r -a groups <<<"$5"
shards=$6
shift 6
[ "${#groups[@]}" -gt 0 ] && shards=${#groups[@]}

mkdir -p "$out"
rm -f "$out"/shard-*.tsv "$out"/shard-*.log
start=$(date +%s)
pids=()
for ((shard = 0; shard < shards; shard++)); do
  kinds=()
  [ "${#groups[@]}" -gt 0 ] && kinds=(+faults-kinds="${groups[$shard]}")
  "$binary" +test=faults "$@" +faults-seed="$seed" +faults-count="$count" +faults-shard="$shard" \
    +faults-shards="$shards" "${kinds[@]}" +faults-list="$out/shard-$shard.tsv" >"$out/shard-$shard.log" 2>&1 &
  pids+=($!)
done

status=0
for ((shard = 0; shard < shards; shard++)); do
  if ! wait "${pids[$shard]}"; then
    echo "shard $shard failed, see $out/shard-$shard.log"
    tail -n 5 "$out/shard-$shard.log"
    status=1
  fi
done
echo "seed $seed: $count upsets in $shards shards, $(($(date +%s) - start)) s"

python3 dv/top/faults_report.py --seed "$seed" --count "$count" "$out"/shard-*.tsv | tee "$out/report.txt"
report=${PIPESTATUS[0]}
[ "$status" -eq 0 ] && [ "$report" -eq 0 ]
