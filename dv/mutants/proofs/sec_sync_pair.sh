#!/usr/bin/env bash
# Copies the sources of a proof into gold/ and gate/, then applies one row of a mutant table to gate/.
# Usage: sec_sync_pair.sh <table> <id> <work> <rtl> <source under rtl>...
set -euo pipefail
table=$1 id=$2 work=$3 rtl=$4
shift 4

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then
  echo "$id: no row in $table"
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for source in "$@"; do
  cp "$rtl/$source" "$work/gold/"
  cp "$rtl/$source" "$work/gate/"
done

name=$(basename "$file")
if [[ ! -f $work/gate/$name ]]; then
  echo "$id: $name is not among the proof's sources"
  exit 1
fi
if ! OLD="$old" NEW="$new" python3 dv/mutants/apply.py "$work/gate/$name" "$line"; then
  echo "$id: $file no longer holds the drawn line once"
  exit 1
fi
if cmp -s "$work/gold/$name" "$work/gate/$name"; then
  echo "$id: the fault changed nothing"
  exit 1
fi
echo "$id: gold and gate differ in $name"
