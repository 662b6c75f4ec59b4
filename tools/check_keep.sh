#!/usr/bin/env bash
# fails unless every register of the keep list has all its bits in the netlist, as many as each of its copies,
# or as many as the count that follows a name alone
set -euo pipefail
list=$1
netlist=$2
[[ -s $netlist ]] || { echo "check_keep: no netlist $netlist"; exit 1; }

# register bits of one name, as cell instances named NAME[i]..$tag or NAME$tag
count_bits() {
  local name=${1//./\\.}
  name=${name//[/\\[}
  name=${name//]/\\]}
  grep -cE "^[[:space:]]+[A-Za-z0-9_]+[[:space:]]+\\\\?${name}(\\[[0-9]+\\])*\\\$" "$netlist" || true
}

failures=0
lines=0
while read -r -a words; do
  [[ ${#words[@]} -eq 0 || ${words[0]} == \#* ]] && continue
  lines=$((lines + 1))
  first=${words[0]}
  a=$(count_bits "$first")

  # a name and the bit count that it must keep
  if [[ ${#words[@]} -eq 2 && ${words[1]} =~ ^[0-9]+$ ]]; then
    if [[ $a -eq 0 || $a -ne ${words[1]} ]]; then
      echo "FAIL $first ($a bits, ${words[1]} expected)"
      failures=$((failures + 1))
    else
      echo "kept $first, $a bits"
    fi
    continue
  fi

  if [[ ${#words[@]} -lt 2 ]]; then
    echo "check_keep: malformed line: ${words[*]}"
    failures=$((failures + 1))
    continue
  fi
  counts="$first ($a bits)"
  bad=0
  [[ $a -eq 0 ]] && bad=1
  for other in "${words[@]:1}"; do
    if [[ $other =~ ^[0-9]+$ ]]; then
      echo "check_keep: malformed line: ${words[*]}"
      bad=1
      continue
    fi
    b=$(count_bits "$other")
    counts+=", $other ($b bits)"
    [[ $b -ne $a ]] && bad=1
  done
  if [[ $bad -ne 0 ]]; then
    echo "FAIL $counts"
    failures=$((failures + 1))
  else
    echo "kept ${words[*]}, $a bits each"
  fi
done <"$list"

if [[ $lines -eq 0 ]]; then
  echo "check_keep: no registers in $list"
  exit 1
fi
echo "check_keep: $lines lines, $failures missing"
[[ $failures -eq 0 ]]
