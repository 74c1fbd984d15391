#!/usr/bin/env bash
# Compile and run a netlist testbench in Icarus: run_icarus.sh <work dir> <testbench top> <pass line> <sources...>
set -u -o pipefail

work=$1
top=$2
pass_line=$3
shift 3

for tool in iverilog vvp /usr/bin/time; do
  command -v "$tool" > /dev/null || { echo "netlist: $tool not found"; exit 1; }
done
for source in "$@"; do
  test -f "$source" || { echo "netlist: $source missing"; exit 1; }
done
mkdir -p "$work"

# Icarus skips the conditional edge paths of the flop models with a "sorry".
# Their delays are all zero, so nothing is lost, and every other message fails.
/usr/bin/time -f "compile: %e s, peak %M kB" -o "$work/compile_time.txt" \
  iverilog -g2012 -o "$work/sim.vvp" -s "$top" "$@" > "$work/compile.log" 2>&1
status=$?
unexpected=$(grep -v "sorry: ifnone with an edge-sensitive path is not supported" "$work/compile.log" | grep -c .)
cat "$work/compile_time.txt"
if [ $status -ne 0 ] || [ "$unexpected" -ne 0 ]; then
  grep -v "sorry: ifnone" "$work/compile.log" | head -n 40
  echo "netlist: compile failed (log in $work/compile.log)"
  exit 1
fi

/usr/bin/time -f "run: %e s, peak %M kB" -o "$work/run_time.txt" \
  vvp -n "$work/sim.vvp" "+transcript=$work/transcript.txt" > "$work/run.log" 2>&1
status=$?
cat "$work/run_time.txt"
grep -v "^VCD\|\$finish called" "$work/run.log" | tail -n 30
if [ $status -ne 0 ] || ! grep -qx "$pass_line" "$work/run.log"; then
  echo "netlist: run failed (log in $work/run.log)"
  exit 1
fi
