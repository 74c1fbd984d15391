#!/usr/bin/env bash
# Applies each mutant of the table to a copy of rtl/ and runs its test against the copy.
set -uo pipefail
table=$1
work=${BUILD:-build}/mutants
mkdir -p "$work"

mutate_and_test() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=$7
  local copy=$work/$id status first first_vars proof="" proof_failed=0 TIMEFORMAT
  # User and system seconds of each step
  local phases=$work/$id.steps
  rm -f "$phases"
  [[ $waiver =~ ^equivalent:\ proved\ by\ make\ ([a-zA-Z0-9_-]+) ]] && proof=${BASH_REMATCH[1]}
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  # The copy runs make in a tree laid out like the repository, so the model is
  # verilated from the same relative paths as the tests' own build and a
  # compiler cache can reuse every object that the fault leaves unchanged.
  for entry in Makefile dv syn; do ln -s "$root/$entry" "$copy/$entry"; done
  # The drawn line may have moved since the draw; a line whose text is gone or no longer unique breaks the row
  if ! OLD="$old" NEW="$new" python3 dv/mutants/apply.py "$copy/$file" "$line"; then
    echo "$id BROKEN: $file no longer holds the drawn line once"
    return
  fi

  # First run
  # A test that runs several seeds or sizes runs its first one alone, on the
  # models that run needs. A fault it catches is a kill by the named test.
  read -r first first_vars <<<"$(first_run "$test")"
  if [[ -n $first ]]; then
    TIMEFORMAT="first-build %U %S"
    if ! { time make -C "$copy" --no-print-directory RTL=rtl BUILD=build $MUTANT_MAKE_VARS $first_vars "$test-build" \
      >"$copy/build.log" 2>&1; } 2>>"$phases"; then
      echo "$id BROKEN: the mutant does not build (not a kill)"
      return
    fi
    TIMEFORMAT="first-run %U %S"
    { time timeout "${MUTANT_TIMEOUT:-900}" make -C "$copy" --no-print-directory RTL=rtl BUILD=build \
      $MUTANT_MAKE_VARS $first_vars "$first" >"$copy/first.log" 2>&1; } 2>>"$phases"
    status=$?
    if [[ $status -ne 124 ]] && failed_run "$status" "$copy/first.log"; then
      echo "$id KILLED by $test (first run)"
      rm -rf "$copy/rtl" "$copy/build"
      return
    fi

    # An equivalence proof shows that no test can tell the mutant from the
    # design, so a survivor of the first run goes to its proof and the rest of
    # the test adds nothing. A failed proof leaves the whole test to decide.
    if [[ -n $proof ]]; then
      TIMEFORMAT="proof %U %S"
      if { time make --no-print-directory "$proof" >"$work/$id.proof.log" 2>&1; } 2>>"$phases"; then
        echo "$id PROVED equivalent by make $proof (survived the first run of $test)"
        rm -rf "$copy/rtl" "$copy/build"
        return
      fi
      proof_failed=1
    fi
  fi

  # Whole test
  TIMEFORMAT="build %U %S"
  if ! { time make -C "$copy" --no-print-directory RTL=rtl BUILD=build $MUTANT_MAKE_VARS "$test-build" \
    >>"$copy/build.log" 2>&1; } 2>>"$phases"; then
    echo "$id BROKEN: the mutant does not build (not a kill)"
    return
  fi
  TIMEFORMAT="test %U %S"
  { time timeout "${MUTANT_TIMEOUT:-900}" make -C "$copy" --no-print-directory RTL=rtl BUILD=build $MUTANT_MAKE_VARS "$test" \
    >"$copy/test.log" 2>&1; } 2>>"$phases"
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "$id TIMEOUT: wall-clock limit reached (not a kill)"
  elif failed_run "$status" "$copy/test.log"; then
    echo "$id KILLED by $test"
  elif ((proof_failed)); then
    echo "$id SURVIVED $test and its proof failed ($work/$id.proof.log)"
  elif [[ -n $proof ]]; then
    # A survivor that a proof shows equivalent counts only when the proof passes in this run
    TIMEFORMAT="proof %U %S"
    if { time make --no-print-directory "$proof" >"$work/$id.proof.log" 2>&1; } 2>>"$phases"; then
      echo "$id PROVED equivalent by make $proof"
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

# A run fails when make fails, when the log has no count of passed checks or
# when a count has failures
failed_run() {
  [[ $1 -ne 0 ]] || ! grep -Eq '^[A-Za-z]*:? *[1-9][0-9]* passed, 0 failed' "$2" ||
    grep -Eq 'passed, [1-9][0-9]* failed' "$2"
}

# Wall, user and system seconds of each row, for the record of a run
run_row() {
  local start=$SECONDS TIMEFORMAT='%U %S'
  { time mutate_and_test "$@" 2>&3; } 3>&2 2>"$work/$1.cpu"
  echo "$((SECONDS - start)) $(cat "$work/$1.cpu")" >"$work/$1.time"
}

# First run of a test: its target, then the make variables that narrow it
first_run() {
  case $1 in
    test-host) echo "test-host HOST_SEEDS=1" ;;
    test-loops) echo "test-loops LOOPS_RUNS=main LOOPS_MAIN_SEEDS=1" ;;
    test-chan-mgr) echo "test-chan-mgr CHAN_MGR_SEEDS=1 CHAN_MGR_FULL_SEEDS= UNIT_MODELS=chan_mgr_8" ;;
    test-correlator) echo "test-correlator CORRELATOR_RUNS=small:+seed=1 UNIT_MODELS=correlator_small" ;;
    test-sec-sync) echo "test-sec-sync-first" ;;
  esac
}
export -f first_run failed_run mutate_and_test run_row
root=$(pwd)
export work root

# Extra make variables for every build and test, such as the C++ optimization
# levels of the Verilator builds (OPT_FAST, OPT_SLOW, OPT_GLOBAL)
export MUTANT_MAKE_VARS=${MUTANT_MAKE_VARS:-}

# Rows whose test took the most CPU time in the suite's recorded times start first.
# A test with no recorded time counts as the longest. A row that an equivalence
# proof covers runs its proof after the first run, and these rows start ahead
# of the others.
declare -A seconds
while read -r name target; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  recorded=$(awk -v n="$name" '$1 == n {print $3}' dv/suite_times.txt 2>/dev/null)
  [[ -n $recorded ]] && seconds[$target]=$recorded
done <dv/tests/cases/suite.txt

results=$work/results.txt
grep -v '^#' "$table" | awk -F'\t' 'NF >= 8' |
  while IFS=$'\t' read -r id unit file line class old new test waiver; do
    proof=0
    [[ ${waiver:-} =~ ^equivalent:\ proved\ by ]] && proof=1
    printf '%s\t%s\t%s\n' "$proof" "${seconds[$test]:-999999}" "$id"
  done | sort -s -k1,1nr -k2,2nr | cut -f3 |
  while read -r order; do
    awk -F'\t' -v id="$order" '$1 == id' "$table" |
      while IFS=$'\t' read -r id unit file line class old new test waiver; do
        printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "${waiver:-}"
      done
  done | xargs -0 -n 7 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'run_row "$@"' _ | sort | tee "$results"

total=$(wc -l <"$results")
killed=$(grep -c ' KILLED ' "$results")
waived=$(grep -c ' WAIVED' "$results")
proved=$(grep -c ' PROVED ' "$results")
echo "mutants: $total run, $killed killed, $proved proved equivalent, $waived waived, $((total - killed - proved - waived)) not killed"
[[ $total -gt 0 && $waived -le 2 && $((killed + proved + waived)) -eq $total ]]
