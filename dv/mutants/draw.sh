#!/usr/bin/env bash
# Draws one-line RTL mutants for a unit and appends them to the table.
# usage: draw.sh UNIT TEST CONTROL_COUNT DATA_COUNT SEED FILE...
# Lines are drawn with shuf from a fixed seed, and each drawn line takes the
# first operator of operators.tsv (in an order also drawn with shuf) that
# applies to it. Control lines hold a condition or a handshake, state, count or
# enable name; the rest are data lines. Rows are only ever appended. With
# DRAW_SINCE set to a commit, only lines added or changed since that commit
# are candidates.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
operators=dv/mutants/operators.tsv
control_words='(if \(|case|cycle|phase|index|state|valid|ready|done|busy|count|_en|enable|grant|req|fault|flush|reserv|zeroiz|stall|take|issue|fire|last|sel|swap|step|ptr|cnt)'
unit=$1
test=$2
control_count=$3
data_count=$4
seed=$5
shift 5

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
changed=$(mktemp)
trap 'rm -f "$candidates" "$changed"' EXIT
for file in "$@"; do
  if [ -n "${DRAW_SINCE:-}" ]; then
    git diff -U0 "$DRAW_SINCE" -- "$file" |
      perl -ne 'if (/^@@ -\S+ \+(\d+)(?:,(\d+))? @@/) { my $n = defined $2 ? $2 : 1; print "$_\n" for $1 .. $1 + $n - 1 }' >"$changed"
  fi
  awk -v file="$file" -v only="${DRAW_SINCE:+$changed}" '
    BEGIN { if (only != "") while ((getline l < only) > 0) keep[l] = 1 }
    only != "" && !(FNR in keep) {next}
    /^[ \t]*(\/\/|`|module|endmodule|localparam|parameter|input|output|assert|cover|property|genvar|\))/ {next}
    /for \(/ {next}
    /^[ \t]*$/ {next}
    {print file "\t" FNR "\t" $0}
  ' "$file"
done >"$candidates"

if [ ! -s "$table" ]; then
  printf 'id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\n' >"$table"
fi
# ids keep counting over rows that left the table because their line is gone
next_id=$(($(cut -f1 "$table" dv/mutants/retired.tsv 2>/dev/null | sed -n 's/^M0*//p' | sort -n | tail -n 1) + 1))

pick() {
  local class=$1 count=$2 chosen=0 file line text name from to new
  while IFS=$'\t' read -r file line text; do
    [ "$chosen" -ge "$count" ] && break
    if [ "$class" = control ]; then
      grep -Eq "$control_words" <<<"$text" || continue
    else
      grep -Eq "$control_words" <<<"$text" && continue
    fi
    awk -F'\t' -v f="$file" -v l="$line" '$2 == f && $3 == l {found = 1} END {exit !found}' "$table" && continue
    while IFS=$'\t' read -r name from to; do
      grep -qP -- "$from" <<<"$text" || continue
      new=$(FROM="$from" TO="$to" perl -pe 's/$ENV{FROM}/$ENV{TO}/' <<<"$text")
      [ "$new" = "$text" ] && continue
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$unit" "$class" \
        "$name" "$(sed 's/^[ \t]*//' <<<"$text")" "$(sed 's/^[ \t]*//' <<<"$new")" "$test" >>"$table"
      next_id=$((next_id + 1))
      chosen=$((chosen + 1))
      break
    done < <(shuf --random-source=<(yes "$seed$line") "$operators")
  done < <(shuf --random-source=<(yes "$seed") "$candidates")
  if [ "$chosen" -lt "$count" ]; then
    echo "draw.sh: only $chosen $class lines found for $unit" >&2
    exit 1
  fi
}

pick control "$control_count"
pick data "$data_count"
