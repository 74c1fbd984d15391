#!/usr/bin/env bash
# Applies each mutant of the table to a copy of rtl/ and runs its test against the copy.
set -uo pipefail
table=$1
work=${BUILD:-build}/mutants
mkdir -p "$work"
killed=0 survived=0 broken=0 waived=0 total=0

while IFS=$'\t' read -r id unit file line class old new test waiver; do
  [[ -z ${id:-} || $id == \#* || $id == id ]] && continue
  total=$((total + 1))
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  target=$copy/$file
  # The drawn line may have moved since the draw; a line whose text is gone or no longer unique breaks the row
  if ! OLD="$old" NEW="$new" LINE="$line" python3 - "$target" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
old = os.environ["OLD"]
index = int(os.environ["LINE"]) - 1
if not (0 <= index < len(lines) and lines[index] == old):
    matches = [n for n, text in enumerate(lines) if text == old]
    if len(matches) != 1:
        sys.exit(1)
    index = matches[0]
lines[index] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id BROKEN: $file no longer holds the drawn line once"
    broken=$((broken + 1))
    continue
  fi
  if ! make --no-print-directory RTL="$copy/rtl" BUILD="$copy/build" "$test-build" >"$copy/build.log" 2>&1; then
    echo "$id BROKEN: the mutant does not build (not a kill)"
    broken=$((broken + 1))
    continue
  fi
  timeout "${MUTANT_TIMEOUT:-900}" make --no-print-directory RTL="$copy/rtl" BUILD="$copy/build" "$test" >"$copy/test.log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "$id TIMEOUT: wall-clock limit reached (not a kill)"
    survived=$((survived + 1))
  elif [[ $status -ne 0 ]] || ! grep -Eq '^[A-Za-z]*:? *[1-9][0-9]* passed, 0 failed' "$copy/test.log" ||
    grep -Eq 'passed, [1-9][0-9]* failed' "$copy/test.log"; then
    echo "$id KILLED by $test"
    killed=$((killed + 1))
  elif [[ -n ${waiver:-} ]]; then
    echo "$id SURVIVED, waived: $waiver"
    waived=$((waived + 1))
  else
    echo "$id SURVIVED $test ($file:$line)"
    survived=$((survived + 1))
  fi
done <"$table"

echo "mutants: $total drawn, $killed killed, $survived survived, $waived waived, $broken broken"
[[ $total -gt 0 && $survived -eq 0 && $broken -eq 0 ]]
