#!/usr/bin/env bash
# Run one SymbiYosys task
# Usage: run.sh FILE TASK OUT_DIR CPU_LIMIT_S

set -u
file=$1
task=$2
out=$3
limit=$4
name=${file}_$task
log=$out/$name.log
result=$out/$name.result
rm -f "$result"

# CPU seconds used by a process and its descendants, the reaped ones included
tree_cpu() {
  cat /proc/[0-9]*/stat 2> /dev/null | awk -v root="$1" -v tick="$(getconf CLK_TCK)" '
    { pid = $1; sub(/^.*\) /, ""); parent[pid] = $2; cpu[pid] = $12 + $13 + $14 + $15 }
    END {
      for (pid in parent) {
        up = pid
        while (up != "" && up != root && up > 1) up = parent[up]
        if (up == root) total += cpu[pid]
      }
      printf "%d", total / tick
    }'
}

# Run the task from the proof directory and stop it once it has used the limit
# in CPU time. The limit counts CPU time, not wall clock, because on a loaded
# machine a proof can wait for a core far longer than it computes. The wall
# clock stops it only at four times the limit.
echo "formal: $file $task started"
start=$(date +%s)
(cd "$(dirname "$0")" && exec timeout $((4 * limit)) sby -f -d "$out/$name" "$file.sby" "$task") > "$log" 2>&1 &
pid=$!
cpu=0
over=0
while kill -0 "$pid" 2> /dev/null; do
  cpu=$(tree_cpu "$pid")
  if [ "$cpu" -ge "$limit" ]; then
    over=1
    kill -TERM "$pid"
    break
  fi
  sleep 5
done
wait "$pid"
rc=$?
secs=$(( $(date +%s) - start ))

# Take the CPU time of a finished run from the finished children of this
# shell. A stopped run keeps its last reading, because its processes end unreaped.
times > "$out/$name.times"
[ "$over" -eq 1 ] || cpu=$(awk 'NR == 2 { split($0, t, /[ms ]+/); printf "%d", t[1] * 60 + t[2] + t[3] * 60 + t[4] }' "$out/$name.times")
rm -f "$out/$name.times"

# Grade the run. sby ends with DONE and rc 0 only when the status matches the
# one the task expects, so a cover task passes once it reaches every cover.
config=$out/$name/config.sby
mode=$(grep -o 'mode [a-z]*' "$config" 2>/dev/null | head -1 | cut -d' ' -f2)
depth=$(grep -o 'depth [0-9]*' "$config" 2>/dev/null | head -1 | cut -d' ' -f2)
engine=$(sed -n '/^\[engines\]/{n;p}' "$config" 2>/dev/null | head -1)
status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | cut -d'(' -f2)
if [ $rc -eq 124 ] || [ $over -eq 1 ]; then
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
line="$verdict $file $task: $mode $reach, $engine, sby ${status:-none}, $secs s, $cpu CPU-s"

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
