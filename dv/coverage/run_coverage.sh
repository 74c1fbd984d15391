#!/usr/bin/env bash
# Runs the top-level tests and the search and sync unit tests on the coverage
# builds, merges their data and prints the RTL coverage report. With
# COV_REUSE=1 the results and data of make test TB_COVERAGE=1, top-level and
# unit alike, are taken instead of running those tests again.
set -u
source "$(dirname "$0")/../test_status.sh"
cases=$1
build=${COV_BUILD:?}
jobs=${COV_JOBS:-2}
reuse=${COV_REUSE:-0}
results=${COV_RESULTS:-build/results}
known=dv/tests/cases/known_failures.txt
data=$build/data
logs=$build/logs
rm -rf "$logs"
mkdir -p "$data" "$logs"
[[ $reuse == 1 ]] || rm -f "$data"/*.dat

# Unit runs and the suite entry that makes each of them with TB_COVERAGE=1
unit_runs="search:search sec_sync_random_seed1:sec_sync sec_sync_random_seed2:sec_sync sec_sync_corners:sec_sync"

# One line a run: name, then the command
{
  if [[ $reuse != 1 ]]; then
    awk '!/^#/ && NF {
      printf "tb-%s %s/%s/Vppy_tb_top +seed=%s +verilator+seed+%s +verilator+rand+reset+2", $1, build, $2, $3, $3
      for (k = 4; k <= NF; k++) printf " %s", $k
      printf "\n"
    }' build="$build" "$cases"
    echo "search $build/search/Vtb_search +verilator+rand+reset+2 +verilator+seed+1 +dir=$build/search"
    for seed in 1 2; do
      echo "sec_sync_random_seed$seed $build/sec_sync/Vtb_sec_sync +verilator+rand+reset+2 +verilator+seed+$seed +test=random +rounds=20"
    done
    echo "sec_sync_corners $build/sec_sync/Vtb_sec_sync +verilator+rand+reset+2 +verilator+seed+3 +test=corners"
  fi
} >"$build/runs.txt"

# The search unit test reads its stimulus and expected results from the reference
if [[ $reuse != 1 ]]; then
  python3 dv/unit/search/search_ref.py gen "$build/search" 64 >"$logs/search_ref_gen.log" 2>&1 ||
    { echo "coverage: search reference generation failed"; exit 1; }
fi

# The search testbench prints no count of its own, so its log is checked
# against the reference, which prints the count.
run_one() {
  local name=$1
  shift
  local log=$logs/$name.log
  timeout "${TEST_TIMEOUT:-1800}" "$@" +verilator+coverage+file+"$data/$name.dat" >"$log" 2>&1
  local code=$?
  if [[ $name == search && $code -eq 0 ]]; then
    python3 dv/unit/search/search_ref.py check "$search_dir" >>"$log" 2>&1 || code=1
  fi
  test_status "$code" "$log" >"$logs/$name.status"
}
export -f run_one test_status
search_dir=$build/search
export data logs search_dir

xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$build/runs.txt"

# Runs taken from make test TB_COVERAGE=1. A unit run takes the status of its suite entry,
# which passes only when every run in it passes.
if [[ $reuse == 1 ]]; then
  {
    awk '!/^#/ && NF {print "tb-" $1, "tb-" $1}' "$cases"
    for run in $unit_runs; do echo "${run%%:*} ${run#*:}"; done
  } >"$build/reused.txt"
  while read -r name entry; do
    cp "$results/$entry.status" "$logs/$name.status" 2>/dev/null || echo fail >"$logs/$name.status"
    ln -sf "$(realpath "$results/$entry.log" 2>/dev/null || echo missing)" "$logs/$name.log"
  done <"$build/reused.txt"
  cat "$build/reused.txt" "$build/runs.txt" >"$build/all_runs.txt"
else
  cp "$build/runs.txt" "$build/all_runs.txt"
fi

status=0
top=()
unit=()
while read -r name _; do
  result=$(cat "$logs/$name.status" 2>/dev/null || echo fail)
  if [[ $result == pass && -s $data/$name.dat ]]; then
    if [[ $name == tb-* ]]; then top+=("$data/$name.dat"); else unit+=("$data/$name.dat"); fi
    echo "PASS $name"
  elif [[ $result == stated ]] && grep -qx "$name" "$known" 2>/dev/null; then
    echo "KNOWN FAILURE $name (not merged, log in $logs/$name.log)"
  else
    echo "FAIL $name (log in $logs/$name.log)"
    status=1
  fi
done <"$build/all_runs.txt"

if ((${#top[@]} == 0 || ${#unit[@]} == 0)); then
  echo "coverage: no passing top-level or unit run to merge"
  exit 1
fi
merge() {
  verilator_coverage --write "$build/$1.dat" "${@:2}" >>"$logs/merge.log" 2>&1 &&
    verilator_coverage --write-info "$build/$1.info" "$build/$1.dat" >>"$logs/merge.log" 2>&1
}
: >"$logs/merge.log"
merge top "${top[@]}" && merge unit "${unit[@]}" ||
  { echo "coverage: merge failed (log in $logs/merge.log)"; exit 1; }

# Unit test data counts only for the search and secondary sync files
python3 dv/coverage/coverage_report.py "$build/top.info" \
  --unit-info "$build/unit.info" --unit-dirs rtl/search rtl/sec_sync \
  --exclusions dv/coverage/exclusions.txt \
  --sources "$build"/{small,full,search,sec_sync}/obj/*__ver.d || status=1

# Cover points of the test plan, from the covergroups in the top-level data
if [[ -f dv/coverage/cover_points.py ]]; then
  python3 dv/coverage/cover_points.py "$build/top.dat" || status=1
else
  echo "cover points: not measured, dv/coverage/cover_points.py is not in this tree"
  if grep -qx cover_points "$known" 2>/dev/null; then
    echo "cover points: listed as a known issue"
  else
    status=1
  fi
fi
exit $status
