#!/usr/bin/env bash
# Proves a mutant equivalent to the design it was made from with eqy.
# usage: prove.sh ID GOLD_TREE GATE_TREE WORK
# The proof folder's config gives TOP (the unit), FILES (its sources), and
# optionally CUT and HIDE. CUT names RAM modules whose ports become ports of
# the unit, so that both copies share read data and their RAM inputs are
# compared. HIDE names the mutated register and the registers that decide
# when it is read. Their names are hidden, so eqy does not match them and
# keeps them inside the partitions they feed, where they start in the state
# that one reset cycle leaves and run forward under the unbounded proof of
# sby's pdr engine. Every other register is matched by name between the two
# copies and cuts the design into partitions, as eqy does. Storage that is
# not reset starts at zero in both copies. The proof passes only when eqy
# proves every partition.
set -euo pipefail
id=$1
gold=$(cd "$2" && pwd)
gate=$(cd "$3" && pwd)
mkdir -p "$4"
work=$(cd "$4" && pwd)
here=$(cd "$(dirname "$0")/$id" && pwd)
CUT=""
HIDE=""
# shellcheck source=/dev/null
. "$here/config"

design() {
  local tree=$1 files="" file name
  for file in $FILES; do files="$files $tree/$file"; done
  echo "read_slang --keep-hierarchy +incdir+$tree/rtl$files --top $TOP"
  echo "hierarchy -top $TOP"
  echo "proc"
  echo "chformal -remove"
  for name in $CUT; do echo "blackbox $name*"; done
  echo "flatten"
  for name in $CUT; do echo "expose -evert t:$name*"; done
  echo "memory"
  echo "opt_clean"
  echo "sim -clock clk -resetn rst_n -rstlen 1 -n 1 -zinit -w $TOP"
  echo "setundef -init -zero"
  for name in $HIDE; do echo "rename -hide w:$name"; done
  echo "opt_clean"
}

{
  echo "[options]"
  echo
  echo "[gold]"
  design "$gold"
  echo
  echo "[gate]"
  design "$gate"
  echo
  # one partition for the whole unit, because a thousand small ones cost
  # more in process starts than in proofs
  echo "[collect *]"
  echo "group *"
  echo
  # a partition that induction from any state proves needs no more
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 2"
  echo
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
  echo "xprop off"
  echo "timeout ${PROOF_TIMEOUT:-1200}"
} >"$work/$id.eqy"

cd "$work"
rm -rf "$id"
eqy -j "${PROOF_JOBS:-1}" "$id.eqy" >"$work/eqy.log" 2>&1 || true
if grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo PASS
else
  grep -m3 "Could not prove\|ERROR" "$work/eqy.log" || echo "no verdict"
  exit 1
fi
