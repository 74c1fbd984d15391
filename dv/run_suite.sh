#!/usr/bin/env bash
# Runs every test named in a suite file and prints one closing count.
# A test on the known-failures list is excused only when its verdict is "stated" (see test_status.sh).
set -u
source "$(dirname "$0")/test_status.sh"
suite=$1
known=dv/tests/cases/known_failures.txt
times=${SUITE_TIMES:-dv/suite_times.txt}
results=${BUILD:-build}/results
mkdir -p "$results"
jobs=${SUITE_JOBS:-2}

run_one() {
  local name=$1 target=$2 log=$results/$1.log start=$SECONDS code TIMEFORMAT='%U %S'
  rm -f "$results/$name.time"
  { time timeout "${TEST_TIMEOUT:-1800}" make --no-print-directory "$target" >"$log" 2>&1; } 2>"$results/$name.cpu"
  code=$?
  test_status "$code" "$log" >"$results/$name.status"
  echo $((SECONDS - start)) "$(awk '{printf "%.0f", $1 + $2}' "$results/$name.cpu")" >"$results/$name.time"
}
export -f run_one test_status
export results

# Longest entries start first, by the CPU seconds of an earlier run. An entry with
# no recorded time is taken as the longest, so a new test never ends up alone
# at the tail of the run.
entries() {
  while read -r name target; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    seconds=$(awk -v n="$name" '$1 == n {print $3}' "$times" 2>/dev/null)
    printf '%s %s %s\n' "${seconds:-999999}" "$name" "$target"
  done <"$suite" | sort -s -k1,1nr | cut -d' ' -f2-
}
entries | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

passed=0 failed=0 expected=0
while read -r name target; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  status=$(cat "$results/$name.status" 2>/dev/null || echo fail)
  listed=no
  grep -qx "$name" "$known" 2>/dev/null && listed=yes
  if [[ $status == pass ]]; then
    passed=$((passed + 1))
    [[ $listed == yes ]] && echo "PASS $name (listed as a known failure; it now passes)" || echo "PASS $name"
  elif [[ $listed == yes && $status == stated ]]; then
    expected=$((expected + 1))
    echo "KNOWN FAILURE $name (see the known issues; log in $results/$name.log)"
    grep -E '^MISSED ' "$results/$name.log" | sed 's/^/    /'
  else
    failed=$((failed + 1))
    [[ $listed == yes ]] &&
      echo "FAIL $name (listed as a known failure, but it did not end on its stated failures; log in $results/$name.log)" ||
      echo "FAIL $name (log in $results/$name.log)"
    tail -n 20 "$results/$name.log" | sed 's/^/    /'
  fi
done <"$suite"

# Wall and CPU seconds of each entry, longest first, in the form of the times file
while read -r name _; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  printf '%s %s\n' "$name" "$(cat "$results/$name.time" 2>/dev/null || echo unknown)"
done <"$suite" | sort -k3,3nr >"$results/times.txt"

echo "$expected known failures"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
