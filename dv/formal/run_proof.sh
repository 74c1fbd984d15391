#!/usr/bin/env bash
# Runs one SymbiYosys proof (file or file:task) and prints one result line
set -u
entry=$1
build=$2
timeout_s=${FORMAL_TIMEOUT:-1800}
file=${entry%%:*}
task=${entry#"$file"}
task=${task#:}
name=$file${task:+_$task}
work=$build/$name
# Each task gets its own work folder. With --prefix the tasks of one file would
# share a status database, and two of them started together can remove it
# under each other.
(cd dv/formal && timeout "$timeout_s" sby -f "$file.sby" $task -d "$work") >"$build/$name.log" 2>&1
result=$(awk 'NR == 1 {print $1}' "$work/status" 2>/dev/null)
mode=$(awk '$1 == "mode" {print $2}' "$work/config.sby" 2>/dev/null)
depth=$(awk '$1 == "depth" {print $2}' "$work/config.sby" 2>/dev/null)
case $mode in
  bmc) kind="bounded, depth $depth" ;;
  cover) kind="covers reached, depth $depth" ;;
  *) kind="unbounded" ;;
esac
if [[ $result == PASS ]]; then
  echo "formal: $name PASS ($kind)"
else
  echo "formal: $name FAIL ($kind, status ${result:-none}, log in $build/$name.log)"
fi
