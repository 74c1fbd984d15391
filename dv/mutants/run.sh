#!/usr/bin/env bash
# Applies each mutant of the table to a copy of rtl/ and runs its test against the copy.
set -uo pipefail
table=$1
work=${BUILD:-build}/mutants
mkdir -p "$work"

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=$7
  local copy=$work/$id status
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  # The drawn line may have moved since the draw; a line whose text is gone or no longer unique breaks the row
  if ! OLD="$old" NEW="$new" python3 dv/mutants/apply.py "$copy/$file" "$line"; then
    echo "$id BROKEN: $file no longer holds the drawn line once"
    return
  fi
  if ! make --no-print-directory RTL="$copy/rtl" BUILD="$copy/build" $MUTANT_MAKE_VARS "$test-build" >"$copy/build.log" 2>&1; then
    echo "$id BROKEN: the mutant does not build (not a kill)"
    return
  fi
  # The first run of a test that runs several seeds or sizes goes alone
  # first. A fault it catches is a kill by the named test, and a mutant that
  # survives it gets the whole test.
  local quick
  quick=$(quick_vars "$test")
  if [[ -n $quick ]]; then
    timeout "${MUTANT_TIMEOUT:-900}" make --no-print-directory RTL="$copy/rtl" BUILD="$copy/build" \
      $MUTANT_MAKE_VARS $quick "$test" >"$copy/test.log" 2>&1
    status=$?
    if [[ $status -ne 124 ]] && { [[ $status -ne 0 ]] ||
      ! grep -Eq '^[A-Za-z]*:? *[1-9][0-9]* passed, 0 failed' "$copy/test.log" ||
      grep -Eq 'passed, [1-9][0-9]* failed' "$copy/test.log"; }; then
      echo "$id KILLED by $test (first run)"
      rm -rf "$copy/rtl" "$copy/build"
      return
    fi
  fi
  timeout "${MUTANT_TIMEOUT:-900}" make --no-print-directory RTL="$copy/rtl" BUILD="$copy/build" $MUTANT_MAKE_VARS "$test" >"$copy/test.log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "$id TIMEOUT: wall-clock limit reached (not a kill)"
  elif [[ $status -ne 0 ]] || ! grep -Eq '^[A-Za-z]*:? *[1-9][0-9]* passed, 0 failed' "$copy/test.log" ||
    grep -Eq 'passed, [1-9][0-9]* failed' "$copy/test.log"; then
    echo "$id KILLED by $test"
  elif [[ $waiver =~ ^equivalent:\ proved\ by\ make\ ([a-zA-Z0-9_-]+) ]]; then
    # A survivor that a proof shows equivalent counts only when the proof passes in this run
    if make --no-print-directory "${BASH_REMATCH[1]}" >"$work/$id.proof.log" 2>&1; then
      echo "$id PROVED equivalent by make ${BASH_REMATCH[1]}"
    else
      echo "$id SURVIVED $test and its proof failed ($work/$id.proof.log)"
    fi
  elif [[ -n $waiver ]]; then
    echo "$id WAIVED: $waiver"
  else
    echo "$id SURVIVED $test ($file:$line)"
  fi
  rm -rf "$copy/rtl" "$copy/build"
}
# Make variables that narrow a test to its first run
quick_vars() {
  case $1 in
    test-host) echo "HOST_SEEDS=1" ;;
    test-chan-mgr) echo "CHAN_MGR_SEEDS=1 CHAN_MGR_FULL_SEEDS=" ;;
    test-correlator) echo "CORRELATOR_RUNS=small:+seed=1" ;;
    test-sec-sync) echo "SEC_SYNC_SEEDS=1" ;;
  esac
}
export -f quick_vars run_row
export work

# Extra make variables for every build and test, such as the C++ optimization
# levels of the Verilator builds (OPT_FAST, OPT_SLOW, OPT_GLOBAL)
export MUTANT_MAKE_VARS=${MUTANT_MAKE_VARS:-}

results=$work/results.txt
grep -v '^#' "$table" | awk -F'\t' 'NF >= 8' |
  while IFS=$'\t' read -r id unit file line class old new test waiver; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "${waiver:-}"
  done | xargs -0 -n 7 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'run_row "$@"' _ | sort | tee "$results"

total=$(wc -l <"$results")
killed=$(grep -c ' KILLED ' "$results")
waived=$(grep -c ' WAIVED' "$results")
proved=$(grep -c ' PROVED ' "$results")
echo "mutants: $total run, $killed killed, $proved proved equivalent, $waived waived, $((total - killed - proved - waived)) not killed"
[[ $total -gt 0 && $waived -le 2 && $((killed + proved + waived)) -eq $total ]]
