#!/bin/bash
# runs the upsets of one seed in shards, one process for each group of job kinds, then merges their lists
set -u
binary=$1
out=$2
seed=$3
count=$4
read -r -a groups <<<"$5"
shift 5
shards=${#groups[@]}

mkdir -p "$out"
rm -f "$out"/shard-*.tsv "$out"/shard-*.log
start=$(date +%s)
pids=()
for ((shard = 0; shard < shards; shard++)); do
  "$binary" +test=faults "$@" +faults-seed="$seed" +faults-count="$count" +faults-shard="$shard" \
    +faults-shards="$shards" +faults-kinds="${groups[$shard]}" +faults-list="$out/shard-$shard.tsv" >"$out/shard-$shard.log" 2>&1 &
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
