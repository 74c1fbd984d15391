#!/usr/bin/env bash
# Runs every test named in a suite file and prints one closing count.
# A test passes when its command exits 0, its log has a line "N passed, 0 failed" with N > 0,
# and no count line with failures.
set -u
suite=$1
known=dv/tests/cases/known_failures.txt
results=${BUILD:-build}/results
mkdir -p "$results"
jobs=${SUITE_JOBS:-2}

run_one() {
  local name=$1 target=$2 log=$results/$1.log
  if timeout "${TEST_TIMEOUT:-1800}" make --no-print-directory "$target" >"$log" 2>&1 &&
     grep -Eq '^[A-Za-z]*:? *[1-9][0-9]* passed, 0 failed' "$log" &&
     ! grep -Eq 'passed, [1-9][0-9]* failed' "$log"; then
    echo pass >"$results/$name.status"
  else
    echo fail >"$results/$name.status"
  fi
}
export -f run_one
export results

while read -r name target; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  printf '%s %s\n' "$name" "$target"
done <"$suite" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

passed=0 failed=0 expected=0
while read -r name target; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  status=$(cat "$results/$name.status" 2>/dev/null || echo fail)
  listed=no
  grep -qx "$name" "$known" 2>/dev/null && listed=yes
  if [[ $status == pass ]]; then
    passed=$((passed + 1))
    [[ $listed == yes ]] && echo "PASS $name (listed as a known failure; it now passes)" || echo "PASS $name"
  elif [[ $listed == yes ]]; then
    expected=$((expected + 1))
    echo "KNOWN FAILURE $name (see the known issues; log in $results/$name.log)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (log in $results/$name.log)"
    tail -n 20 "$results/$name.log" | sed 's/^/    /'
  fi
done <"$suite"

echo "$expected known failures"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
