#!/usr/bin/env bash
# Proves a mutant equivalent to the design it was made from with a Yosys and ABC
# miter, for the rows that have no eqy proof yet: both copies leave
# a common reset with the same state, take the same inputs, and must give the
# same outputs in every cycle after it (an unbounded proof).
# usage: miter.sh ID GOLD_TREE GATE_TREE WORK
# The proof folder holds a config with TOP (the unit), FILES (its sources),
# optionally CUT (RAM modules whose ports become miter ports, so the copies
# share read data and their RAM inputs are compared), and optionally an
# observe.v wrapper of the unit naming what the unit's users can see.
set -euo pipefail
id=$1
gold=$(cd "$2" && pwd)
gate=$(cd "$3" && pwd)
mkdir -p "$4"
work=$(cd "$4" && pwd)
here=$(cd "$(dirname "$0")/$id" && pwd)
CUT=""
# shellcheck source=/dev/null
. "$here/config"
top=$TOP
[ -f "$here/observe.v" ] && top=observe

load() {
  local tree=$1 name=$2 files="" file
  for file in $FILES; do files="$files $tree/$file"; done
  [ -f "$here/observe.v" ] && files="$files $here/observe.v"
  echo "read_slang --keep-hierarchy +incdir+$tree/rtl $files --top $top"
  echo "hierarchy -top $top"
  echo "proc"
  for file in $CUT; do echo "blackbox $file*"; done
  echo "flatten"
  [ -n "$CUT" ] && echo "expose -evert $(for file in $CUT; do printf 't:%s* ' "$file"; done)"
  echo "opt_clean"
  echo "rename $top $name"
  echo "design -stash $name"
}

{
  load "$gold" gold
  load "$gate" gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "miter -equiv -flatten -make_assert gold gate miter"
  echo "hierarchy -top miter"
  echo "memory"
  # both copies leave one reset cycle together, storage that is not reset starts at zero
  echo "sim -clock in_clk -resetn in_rst_n -rstlen 1 -n 1 -zinit -w miter"
  echo "setundef -init -zero"
  echo "write_rtlil $work/miter.il"
} >"$work/miter.ys"
yosys -q -l "$work/miter.log" "$work/miter.ys" >/dev/null 2>&1

{
  echo "read_rtlil $work/miter.il"
  echo "hierarchy -top miter"
  echo "memory_nordff"
  echo "async2sync"
  echo "chformal -assume -early"
  echo "formalff -setundef -clk2ff -ff2anyinit -hierarchy"
  echo "setundef -undriven -anyseq"
  echo "opt -full"
  echo "techmap"
  echo "opt -fast"
  echo "memory_map -formal"
  echo "formalff -clk2ff -ff2anyinit"
  echo "simplemap"
  echo "dffunmap"
  echo "aigmap"
  echo "opt_clean"
  echo "write_aiger -I -B -zinit -no-startoffset $work/miter.aig"
} >"$work/aiger.ys"
yosys -q -l "$work/aiger.log" "$work/aiger.ys" >/dev/null 2>&1

# signal correspondence, then induction and interpolation on what is left
# an undecided run leaves its reduced miter in the folder it runs in
(cd "$work" && timeout "${PROOF_TIMEOUT:-1200}" yosys-abc -c "read_aiger $work/miter.aig; fold; strash; dprove -v") \
  >"$work/abc.log" 2>&1 || true
if grep -q 'Networks are equivalent' "$work/abc.log"; then
  echo PASS
else
  grep -m1 'Networks are' "$work/abc.log" || echo "no verdict"
  exit 1
fi
