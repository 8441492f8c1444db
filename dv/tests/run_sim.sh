#!/usr/bin/env bash
# Run one top-level simulation
# Usage: run_sim.sh BUILD_DIR CONFIG RUN SEED TESTS LIMIT_US [PLUSARGS...]

set -u
dir=$1
config=$2
run=$3
seed=$4
tests=$5
limit=$6
shift 6

log=$dir/$run.log
result=$dir/$run.result
rm -f "$result" "$dir/$run.dat"

# Run the simulation, which also writes its coverage data, and print its time
status=0
if [ -x "$dir/Vbn_tb_top" ]; then
  TIMEFORMAT="run $config $run: %0R s, %0U s user, %0S s system"
  time (cd "$dir" && timeout 900 stdbuf -oL ./Vbn_tb_top +TEST="$tests" +SEED="$seed" \
    +LIMIT_US="$limit" +verilator+error+limit+100000 +verilator+coverage+file+"$run.dat" \
    "$@" > "$run.log" 2>&1)
  status=$?
else
  echo "no simulator for $config, see $dir/build.log" > "$log"
  status=127
fi

# Grade each test from its own section of the log. An assertion error inside
# the section fails the test. A missing verdict or the time limit marks it
# BROKEN, which the known-issue list never excuses.
for test in ${tests//,/ }; do
  verdict=$(awk -v t="$test" '
    $0 ~ ("\\] " t ": start$") { inside = 1; errors = 0; next }
    inside && /(%Error|Assertion failed)/ { errors++ }
    inside && $0 == ("PASSED " t) { print (errors ? "FAILED" : "PASSED"); exit }
    inside && $0 == ("FAILED " t) { print "FAILED"; exit }
    inside && $0 == ("ABORTED " t) { print "ABORTED"; exit }
  ' "$log" 2>/dev/null)
  case "$verdict" in
    PASSED) line="PASSED $config $test" ;;
    FAILED) line="FAILED $config $test ($log)" ;;
    ABORTED) line="BROKEN $config $test (time limit of $limit us, $log)" ;;
    *) line="BROKEN $config $test (no verdict, exit status $status, $log)" ;;
  esac
  echo "$line" | tee -a "$result"
done
