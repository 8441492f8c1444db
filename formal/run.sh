#!/usr/bin/env bash
# Run one SymbiYosys task
# Usage: run.sh FILE TASK OUT_DIR TIMEOUT_S

set -u
file=$1
task=$2
out=$3
limit=$4
name=${file}_$task
log=$out/$name.log
result=$out/$name.result
rm -f "$result"

# Run the task from the proof directory
echo "formal: $file $task started"
start=$(date +%s)
(cd "$(dirname "$0")" && timeout "$limit" sby -f -d "$out/$name" "$file.sby" "$task") > "$log" 2>&1
rc=$?
secs=$(( $(date +%s) - start ))

# Grade the run. sby ends with DONE and rc 0 only when the status matches the
# one the task expects, so a cover task passes once it reaches every cover.
config=$out/$name/config.sby
mode=$(grep -o 'mode [a-z]*' "$config" 2>/dev/null | head -1 | cut -d' ' -f2)
depth=$(grep -o 'depth [0-9]*' "$config" 2>/dev/null | head -1 | cut -d' ' -f2)
engine=$(sed -n '/^\[engines\]/{n;p}' "$config" 2>/dev/null | head -1)
status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | cut -d'(' -f2)
if [ $rc -eq 124 ]; then
  verdict=TIMEOUT
elif [ $rc -eq 0 ] && [ -n "$status" ]; then
  verdict=PASSED
else
  verdict=FAILED
fi
if [ "$mode" = prove ]; then
  reach="induction length ${depth:-none}"
  [ -z "$depth" ] && reach="unbounded"
else
  reach="depth ${depth:-none}"
fi
line="$verdict $file $task: $mode $reach, $engine, sby ${status:-none}, $secs s"

# Give the last frame a stopped abc bmc3 run cleared, so its depth is known
frame=$(sed -n 's/.*engine_0: *\([0-9][0-9]*\) + .*/\1/p' "$log" | tail -1)
if [ "$verdict" = TIMEOUT ] && [ -n "$frame" ]; then
  line="$line, no counterexample up to frame $frame"
fi
echo "$line" > "$result"
echo "formal: $line"

# Name the failed property
if [ "$verdict" != PASSED ]; then
  grep -h 'failed assertion\|summary: engine' "$log" | tail -3
  exit 1
fi
