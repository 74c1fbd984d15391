#!/usr/bin/env bash
# Draws COUNT mutant lines from one unit's RTL and appends them to the mutant table.
# usage: dv/mutants/draw.sh UNIT COUNT TEST_TARGET
set -euo pipefail
unit=$1 count=$2 test=$3
table=dv/mutants/mutants.tsv
seed_file=$(mktemp)
trap 'rm -f "$seed_file"' EXIT
yes "popayan-bb-$unit" | head -c 65536 >"$seed_file"

# Fault operators, tried in this order on each drawn line
operators=(
  '==|!='
  '!=|=='
  '&&|||'
  '|||&&'
  ' < | <= '
  ' > | >= '
  ' + | - '
  ' - | + '
  "1'b1|1'b0"
  "1'b0|1'b1"
  ' & | | '
  ' | | & '
  ' ^ | & '
  "'1|'0"
  "'0|'1"
  '~|'
)

mutate() {
  local text=$1 pair old new
  for pair in "${operators[@]}"; do
    old=${pair%%|*}
    new=${pair#*|}
    [[ $pair == '&&|||' ]] && { old='&&'; new='||'; }
    [[ $pair == '|||&&' ]] && { old='||'; new='&&'; }
    if [[ $text == *"$old"* ]]; then
      printf '%s' "${text/"$old"/"$new"}"
      return 0
    fi
  done
  return 1
}

# Candidate lines: statements with an operator, outside comments and checkers
candidates() {
  local file
  for file in $(ls rtl/"$unit"/*.sv | grep -v checker | sort); do
    awk -v f="$file" '
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(module|input|output|import|parameter|localparam|typedef|`)/ { next }
      /(==|!=|&&|\|\||[^<] < | > | \+ | - |1.b[01]| & | \| | \^ |.[01][^0-9]|~)/ { print f ":" NR }
    ' "$file"
  done
}

is_control() {
  [[ $1 =~ (valid|ready|state|enable|_en[^a-z]|pending|busy|start|done|count|if\ \(|case|full|empty|grant|request) ]]
}

control=() data=()
while IFS= read -r location; do
  file=${location%%:*} line=${location##*:}
  text=$(sed -n "${line}p" "$file")
  if is_control "$text"; then control+=("$location"); else data+=("$location"); fi
done < <(candidates)

want_control=$(((count + 1) / 2))
want_data=$((count - want_control))
next_id=$(($(grep -cv '^#' "$table" 2>/dev/null || echo 0) + 1))

emit() {
  local class=$1 location=$2 file line text mutated
  file=${location%%:*} line=${location##*:}
  text=$(sed -n "${line}p" "$file")
  mutated=$(mutate "$text") || return 1
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" "$text" "$mutated" "$test" >>"$table"
  next_id=$((next_id + 1))
}

picked=0
for location in $(printf '%s\n' "${control[@]}" | shuf --random-source="$seed_file"); do
  [[ $picked -ge $want_control ]] && break
  emit control "$location" && picked=$((picked + 1))
done
picked=0
for location in $(printf '%s\n' "${data[@]}" | shuf --random-source="$seed_file"); do
  [[ $picked -ge $want_data ]] && break
  emit data "$location" && picked=$((picked + 1))
done
