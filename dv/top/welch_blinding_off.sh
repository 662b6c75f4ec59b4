#!/usr/bin/env bash
# Copies rtl/ and applies every row of welch_blinding_off.tsv to the copy.
# Each old text must occur exactly once in its file.
# usage: welch_blinding_off.sh COPY
set -euo pipefail
cd "$(dirname "$0")/../.."
copy=$1
table=dv/top/welch_blinding_off.tsv
rm -rf "$copy"
mkdir -p "$copy"
cp -r rtl "$copy/"

grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id file old new effect; do
  count=$(grep -cF -- "$old" "$copy/$file" || true)
  if [ "$count" != 1 ]; then
    echo "$id: '$old' occurs $count times in $file" >&2
    exit 1
  fi
  OLD="$old" NEW="$new" perl -i -pe 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$copy/$file"
  echo "$id $file: $effect"
done
