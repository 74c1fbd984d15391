#!/usr/bin/env bash
# Draws COUNT mutant lines from one unit's RTL and appends them to the mutant table.
# usage: dv/mutants/draw.sh UNIT COUNT TEST_TARGET
set -euo pipefail
unit=$1 count=$2 test=$3
table=dv/mutants/mutants.tsv
seed_file=$(mktemp)
candidates=$(mktemp)
trap 'rm -f "$seed_file" "$candidates"' EXIT
head -c 65536 < <(yes "popayan-bb-$unit") >"$seed_file"

# Statement lines of the unit (checkers excluded) with a fault from the fixed operator list,
# one line per candidate: class, file, line number, mutated text
python3 - "$unit" >"$candidates" <<'PY'
import glob, re, sys
unit = sys.argv[1]
operators = [
    (" == ", " != "), (" != ", " == "), (" && ", " || "), (" || ", " && "),
    (" < ", " <= "), (" > ", " >= "), (" + ", " - "), (" - ", " + "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" & ", " | "), (" | ", " & "),
    (" ^ ", " & "), ("'1", "'0"), ("'0", "'1"), ("!", ""), ("~", ""),
]
skip = re.compile(r"^\s*(//|logic\b|wire\b|bit\b|int\b|localparam\b|parameter\b|typedef\b|input\b|output\b|"
                  r"import\b|module\b|endmodule|package\b|`|for \(genvar|assert\b|assume\b|cover\b|\w+\s*:\s*assert)")
control = re.compile(r"valid|ready|state|enable|_en\b|pending|busy|start|done|count|\bif \(|case|full|empty|grant|request|reset|rst")
for path in sorted(glob.glob(f"rtl/{unit}/*.sv")):
    if "checker" in path or path.endswith("_bind.sv"):
        continue
    for number, text in enumerate(open(path).read().split("\n"), 1):
        if skip.search(text) or "<= " in text and " <= " not in text:
            continue
        code = text.split("//")[0]
        for old, new in operators:
            position = code.find(old)
            if old == "!" and (position < 0 or code[position:position + 2] == "!="):
                continue
            if position >= 0:
                mutated = text[:position] + new + text[position + len(old):]
                kind = "control" if control.search(code) else "data"
                print(f"{kind}\t{path}\t{number}\t{mutated}")
                break
PY

want_control=$(((count + 1) / 2))
want_data=$((count - want_control))
rows=$(grep -cv '^#' "$table" || true)
next_id=$((rows + 1))

for class in control data; do
  want=$want_data
  [[ $class == control ]] && want=$want_control
  while IFS=$'\t' read -r kind file line mutated; do
    text=$(sed -n "${line}p" "$file")
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$unit" "$file" "$line" "$kind" "$text" "$mutated" "$test" >>"$table"
    next_id=$((next_id + 1))
  done < <(grep "^$class	" "$candidates" | shuf --random-source="$seed_file" | head -n "$want")
done
