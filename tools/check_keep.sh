#!/usr/bin/env bash
# fails unless every register of the keep list has all its bits in the netlist, as many as its twin
set -euo pipefail
list=$1
netlist=$2
[[ -s $netlist ]] || { echo "check_keep: no netlist $netlist"; exit 1; }

# register bits of one name, as cell instances named NAME[i]..$tag or NAME$tag
count_bits() {
  local name=${1//./\\.}
  grep -cE "^[[:space:]]+[A-Za-z0-9_]+[[:space:]]+\\\\?${name}(\\[[0-9]+\\])*\\\$" "$netlist" || true
}

failures=0
pairs=0
while read -r first second rest; do
  [[ -z ${first:-} || $first == \#* ]] && continue
  if [[ -z ${second:-} || -n ${rest:-} ]]; then
    echo "check_keep: malformed line: $first ${second:-} ${rest:-}"
    failures=$((failures + 1))
    continue
  fi
  pairs=$((pairs + 1))
  a=$(count_bits "$first")
  b=$(count_bits "$second")
  if [[ $a -eq 0 || $a -ne $b ]]; then
    echo "FAIL $first ($a bits) and $second ($b bits)"
    failures=$((failures + 1))
  else
    echo "kept $first and $second, $a bits each"
  fi
done <"$list"

if [[ $pairs -eq 0 ]]; then
  echo "check_keep: no pairs in $list"
  exit 1
fi
echo "check_keep: $pairs pairs, $failures missing"
[[ $failures -eq 0 ]]
