#!/bin/bash
# Mutant run
#
# Usage: dv/mutants/run.sh [id]
# Without an id, the unmutated tree runs every catching run first, then every
# row of dv/mutants/mutants.tsv runs. A catching run is test-npt or a run of
# dv/dv.mk as build/run, optionally narrowed to build/run/test+test. Each run
# works in its own copy under build/mutants and never writes to rtl/ or dv/.
# A row of dv/mutants/waivers.tsv is only checked for its line there, because
# make mutants-eqy proves it equivalent. Naming it as the id simulates it.
# MUTANT_RESULTS names the build folder of a make test on this tree, whose
# up-to-date passing results stand in for the unmutated runs.

set -u
self=$(realpath "$0")
cd "$(dirname "$self")/../.."
unset MAKEFLAGS MFLAGS MAKELEVEL
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
out=${MUTANT_BUILD:-build/mutants}
limit=${MUTANT_LIMIT:-1500}
results=${MUTANT_RESULTS:-}
jobs=${MUTANT_JOBS:-$(nproc)}
export TMPDIR=${TMPDIR:-/tmp}

# Value of a make variable
value_of() {
  make -s --no-print-directory "$@" --eval 'print-%: ; @echo $($*)'
}

# Seconds left before the deadline of the caller, at least one
left() {
  local seconds=$((deadline - SECONDS))
  [ $seconds -gt 0 ] || seconds=1
  echo $seconds
}

# Build the top level at -O0 and without coverage, because a mutant build runs
# only its short catching tests. The generated files of the root module are
# compiled one by one, so ccache serves every file that a mutant leaves as it
# was (m01 took 25 CPU-s instead of 59). The data-flow optimization is off,
# because it numbers its temporaries across the whole design, so one changed
# line could rename them in the model header and every file was compiled again.
# OPT_SLOW is left empty, which is -O0 as well, because the fast and slow
# precompiled headers would otherwise share one cache entry and the slow files
# would miss. The bn_npt unit builds keep the flags of make test, so that its
# objects serve them.
MUTANT_OPT='OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0'
MUTANT_MODEL=Vbn_tb_top

# Verilator's own make step gets the class makefile as its goal, which is up to
# date, so it compiles nothing and build_top compiles the model.
MUTANT_CXX="-fno-dfg --output-groups 0 -MAKEFLAGS ${MUTANT_MODEL}_classes.mk"
mkdir -p "$out"
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$(realpath "$out")/ccache} CCACHE_BASEDIR=$PWD
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# Wait for session pid, and end every process in it at the first line of log
# that matches pattern or at the deadline of the caller. The whole session is
# ended because timeout puts the simulator in a process group of its own.
watch() {
  local pid=$1 log=$2 pattern=$3 members
  while kill -0 "$pid" 2> /dev/null; do
    if grep -qE "$pattern" "$log" 2> /dev/null || [ $SECONDS -ge "$deadline" ]; then
      members=$(ps -o pid= -s "$pid")
      [ -z "$members" ] || kill $members 2> /dev/null
      break
    fi
    sleep 1
  done
  wait "$pid" 2> /dev/null
}

# Copy what the tests need, once, so that every run sees the same sources
snapshot() {
  echo "mutants: copying the tree to $out/tree"
  rm -rf "$out/tree"
  mkdir -p "$out/tree/formal" "$out/tree/model" "$out/tree/syn"
  cp -r rtl dv sw Makefile "$out/tree/"
  cp formal/formal.mk "$out/tree/formal/"
  cp model/model.mk "$out/tree/model/"
  cp syn/syn.mk "$out/tree/syn/"
}

# Tests of a catching run config/run[/test+test], one a line with its seed
tests_of() {
  local config=${1%%/*} rest=${1#*/} run entry seed list
  run=${rest%%/*}
  entry=$(value_of "print-DV_RUNS_$config" | tr ' ' '\n' | awk -F: -v run="$run" '$1 == run')
  [ -n "$entry" ] || return 1
  seed=$(cut -d: -f2 <<<"$entry")
  list=$(cut -d: -f3 <<<"$entry")
  [ "$rest" = "$run" ] || list=${rest#*/}
  tr '+' '\n' <<<"$list" | awk -v seed="$seed" 'NF { print seed, $1 }'
}

# Classes of one list in the generated class makefile, one a line
model_classes() {
  awk -v list="VM_CLASSES_$2" '$1 == list { inside = 1; next }
    inside && NF == 0 { inside = 0 }
    inside && $1 != "\\" { print $1 }' "$1/${MUTANT_MODEL}_classes.mk"
}

# Verilate and compile one top-level configuration in dir. Every class file
# outside the root module (testbench classes, interfaces, std) is compiled in
# one unit per optimization level, because each file alone costs at least
# 0.7 CPU-s of template instantiation. No row changes them, so ccache serves
# both units from the unmutated build.
build_top() {
  local dir=$1 config=$2 model level classes kept unit root lists=()
  model=$dir/build/dv/$config
  timeout "$(left)" make -C "$dir" BUILD=build "DV_CXX=$MUTANT_CXX" DV_COVERAGE= \
    "build/dv/$config/$MUTANT_MODEL" >> "$dir/test.log" 2>&1
  [ -f "$model/${MUTANT_MODEL}_classes.mk" ] || return 1
  [ -x "$model/$MUTANT_MODEL" ] && return 0

  # Split each list into the root module and the rest
  root="^$MUTANT_MODEL(___024root(__[0-9]+)?(__Slow)?|__ConstPool__.*|__main)?\$"
  for level in FAST SLOW; do
    classes=$(model_classes "$model" $level)
    kept=$(grep -E "$root" <<< "$classes")
    unit=${MUTANT_MODEL}__tb
    [ $level = FAST ] || unit=${unit}__Slow
    grep -vE "$root" <<< "$classes" | awk '{ printf "#include \"%s.cpp\"\n", $1 }' > "$model/$unit.cpp"
    lists+=("VM_CLASSES_$level=$(echo $kept $unit)")
  done

  # Compile with two jobs, as the Verilator build of make test does
  echo "mutants: $dir compiling $config, $(grep -c . "$model/${MUTANT_MODEL}__tb.cpp") fast and" \
    "$(grep -c . "$model/${MUTANT_MODEL}__tb__Slow.cpp") slow class files in one unit each" >> "$dir/test.log"
  timeout "$(left)" make -C "$model" -f "$MUTANT_MODEL.mk" -j 2 $MUTANT_OPT "${lists[@]}" \
    "$MUTANT_MODEL" >> "$model/build.log" 2>&1
}

# Run the bn_npt unit configurations one at a time and stop at the first failed check.
# The log is line buffered, so the first error line ends the run at once.
# Print passed, failed, not built, no verdict or timed out.
run_npt() {
  local dir=$1 deadline=$2 config unit pid verdict=passed
  for config in $(value_of -f dv/unit/npt/npt.mk print-NPT_UNIT_CONFIGS); do
    unit=$dir/build/npt-unit/$config
    echo "mutants: $dir test-npt $config" >> "$dir/test.log"
    timeout "$(left)" make -C "$dir" -f dv/unit/npt/npt.mk BUILD=build \
      "build/npt-unit/$config/Vtb_npt" >> "$dir/test.log" 2>&1
    if [ ! -x "$unit/Vtb_npt" ]; then
      if [ $SECONDS -ge "$deadline" ]; then echo "timed out"; else echo "not built"; fi
      return
    fi
    rm -f "$unit/run.log"
    (cd "$unit" && exec setsid stdbuf -oL ./Vtb_npt +verilator+seed+1 > run.log 2>&1) &
    pid=$!
    watch "$pid" "$unit/run.log" '^FAIL|error at cycle|Assertion failed'
    if grep -qE '^FAIL|error at cycle|Assertion failed' "$unit/run.log"; then verdict=failed
    elif grep -qE '^[0-9]+ passed, 0 failed' "$unit/run.log"; then verdict=passed
    elif [ $SECONDS -ge "$deadline" ]; then verdict="timed out"
    else verdict="no verdict"; fi
    grep -E '^(PASS|FAIL)|error at cycle|Assertion failed' "$unit/run.log" >> "$dir/test.log"
    [ "$verdict" = passed ] || break
  done
  echo "$verdict"
}

# Run the tests of one catching run one at a time and stop at the first failed
# check. A failed check, an assertion, a protocol error or the testbench's own
# time limit fails a test. The wall clock never does.
# Print passed, failed, not built, no verdict or timed out.
run_tests() {
  local dir=$1 catch=$2 deadline=$3 config run seed test result sim log pid verdict=passed
  config=${catch%%/*}
  run=${catch#*/}
  run=${run%%/*}
  : > "$dir/test.log"
  build_top "$dir" "$config"
  if [ ! -x "$dir/build/dv/$config/Vbn_tb_top" ]; then
    if [ $SECONDS -ge "$deadline" ]; then echo "timed out"; else echo "not built"; fi
    return
  fi
  while read -r seed test; do
    result=$dir/build/dv/$config/$run.result
    sim=$dir/build/dv/$config/$run.log
    rm -f "$result" "$sim"
    setsid make -C "$dir" BUILD=build "DV_CXX=$MUTANT_CXX" DV_COVERAGE= \
      "DV_RUNS_$config=$run:$seed:$test" "build/dv/$config/$run.result" >> "$dir/test.log" 2>&1 &
    pid=$!
    watch "$pid" "$sim" 'Assertion failed|CHECK FAILED| ERROR |^FAILED '
    log=$dir/$config.$run.$test.log
    cp "$sim" "$log" 2> /dev/null
    if grep -qE '^FAILED|^BROKEN .*\(time limit' "$result" 2> /dev/null; then verdict=failed
    elif grep -qE 'Assertion failed|CHECK FAILED| ERROR ' "$log" 2> /dev/null; then verdict=failed
    elif grep -q '^PASSED' "$result" 2> /dev/null; then verdict=passed
    elif [ $SECONDS -ge "$deadline" ]; then verdict="timed out"
    else verdict="no verdict"; fi
    echo "mutants: $dir $config/$run/$test $verdict" >> "$dir/test.log"
    [ "$verdict" = passed ] || break
  done < <(cd "$dir" && tests_of "$catch")
  echo "$verdict"
}

# Check that make test passed the catching runs of one build on this very tree
passed_by_test() {
  local base=$1 config catch run log
  [ -n "$results" ] || return 1
  if [ "$base" = npt ]; then
    for config in $(value_of -f dv/unit/npt/npt.mk print-NPT_UNIT_CONFIGS); do
      log=$results/npt-unit/$config/run.log
      make -q -f dv/unit/npt/npt.mk "BUILD=$results" "$log" 2> /dev/null || return 1
      grep -qE '^[1-9][0-9]* passed, 0 failed$' "$log" || return 1
    done
    return 0
  fi
  for catch in $(catching_runs "$base"); do
    config=${catch%%/*}
    run=${catch#*/}
    run=${run%%/*}
    log=$results/dv/$config/$run.result
    make -q "BUILD=$results" "$log" 2> /dev/null || return 1
    while read -r _ test; do
      grep -qx "PASSED $config $test" "$log" || return 1
    done < <(tests_of "$catch")
  done
}

# Catching runs of the rows, or of those of one build (base-<config>), one a line
catching_runs() {
  awk -F'\t' -v config="${1:-}" '!/^#/ && (config == "" || index($7, config "/") == 1) { print $7 }' "$table" \
    | sort -u
}

# Set cpu to the CPU seconds of the finished children of this process. The
# times builtin must run in this shell, not in a command substitution.
cpu_used() {
  times > "$out/times.$$"
  cpu=$(awk 'NR == 2 { split($0, t, /[ms ]+/); printf "%d", t[1] * 60 + t[2] + t[3] * 60 + t[4] }' "$out/times.$$")
  rm -f "$out/times.$$"
}

# Build the unmutated tree of one base (npt or a top-level configuration) with
# the mutant settings, so that ccache holds the objects that later rows share
prime() {
  local dir=$1 base=$2 config
  if [ "$base" = npt ]; then
    for config in $(value_of -f dv/unit/npt/npt.mk print-NPT_UNIT_CONFIGS); do
      timeout "$(left)" make -C "$dir" -f dv/unit/npt/npt.mk BUILD=build \
        "build/npt-unit/$config/Vtb_npt" >> "$dir/test.log" 2>&1
    done
  else
    build_top "$dir" "$base"
  fi
}

# Run one row, or the unmutated tree against every catching run (base-<config>)
run_one() {
  local id=$1 dir=$out/$1 file line kind old new catch text status start=$SECONDS deadline
  deadline=$((SECONDS + limit))
  rm -rf "$dir"
  cp -r "$out/tree" "$dir"
  if [[ $id == base-* ]] && passed_by_test "${id#base-}"; then
    prime "$dir" "${id#base-}"
    echo passed > "$dir/status"
    cpu_used
    echo "mutants: $id unmutated passed in make test ($results), built for the cache ($((SECONDS - start)) s, $cpu CPU-s)"
    return
  fi

  if [ "$id" = base-npt ]; then
    status=$(run_npt "$dir" "$deadline")
    echo "$status" > "$dir/status"
    cpu_used
    echo "mutants: $id unmutated $status ($((SECONDS - start)) s, $cpu CPU-s)"
    return
  fi
  if [[ $id == base-* ]]; then
    status=passed
    for catch in $(catching_runs "${id#base-}"); do
      if ! (cd "$dir" && tests_of "$catch" > /dev/null); then
        status="no run $catch"
        break
      fi
      status=$(run_tests "$dir" "$catch" "$deadline")
      [ "$status" = passed ] || break
    done
    echo "$status" > "$dir/status"
    cpu_used
    echo "mutants: $id unmutated $status ($((SECONDS - start)) s, $cpu CPU-s)"
    return
  fi

  IFS=$'\t' read -r _ file line kind old new catch < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "${file:-}" ]; then
    echo "mutants: no row $id in $table"
    return 1
  fi

  # Apply the change where the old text still stands, or at the nearest same line within 30 lines
  text=$(sed -n "${line}p" "$dir/$file" | sed 's/^ *//')
  if [ "$text" != "$old" ]; then
    moved=$(awk -v old="$old" -v line="$line" '
      { sub(/^ */, "") }
      $0 == old { d = NR - line; if (d < 0) d = -d; if (d <= 30 && (best == "" || d < bestd)) { best = NR; bestd = d } }
      END { if (best != "") print best }' "$dir/$file")
    if [ -n "$moved" ]; then
      echo "mutants: $id $file:$line moved to line $moved"
      line=$moved
      text=$old
    fi
  fi
  if [ "$text" != "$old" ]; then
    status="line gone"
  elif [ -n "${MUTANT_WORKER:-}" ] && awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
    status=waived
  elif [ "$catch" != test-npt ] && ! (cd "$dir" && tests_of "$catch" > /dev/null); then
    status="no run $catch"
  else
    NEW=$new awk -v line="$line" 'NR == line { match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
      "$out/tree/$file" > "$dir/$file"
    if [ "$catch" = test-npt ]; then
      status=$(run_npt "$dir" "$deadline")
    else
      status=$(run_tests "$dir" "$catch" "$deadline")
    fi
    case $status in
      failed) status=killed ;;
      passed) status=survived ;;
      "timed out") status="no verdict (wall-clock limit)" ;;
    esac
  fi
  echo "$status" > "$dir/status"
  cpu_used
  echo "mutants: $id $file:$line $catch $status ($((SECONDS - start)) s, $cpu CPU-s)"
}

if [ $# -gt 0 ]; then
  [ -n "${MUTANT_WORKER:-}" ] || snapshot
  run_one "$1"
  case $(cat "$out/$1/status" 2> /dev/null) in
    killed | passed | waived) exit 0 ;;
    *) exit 1 ;;
  esac
fi

# Run the unmutated builds first, so that ccache holds their objects, then
# every row whose catching run matches MUTANT_TESTS
mkdir -p "$out"
snapshot
select=${MUTANT_TESTS:-.}
ids=$(awk -F'\t' -v select="$select" '!/^#/ && $7 ~ select { print $1 }' "$table")
bases=$(awk -F'\t' -v select="$select" '!/^#/ && $7 ~ select { c = $7; sub(/\/.*/, "", c); if (c == "test-npt") c = "npt"; print "base-" c }' "$table" | sort -u)
echo "mutants: $(echo $ids | wc -w) rows and $(echo $bases | wc -w) unmutated builds, $jobs at a time, limit $limit s each"
printf '%s\n' $bases | MUTANT_WORKER=1 xargs -P "$jobs" -I{} "$self" {}
printf '%s\n' $ids | MUTANT_WORKER=1 xargs -P "$jobs" -I{} "$self" {}

# Sum up
killed=0 survived=0 waived=0 not_built=0 gone=0 base_failed=0
for base in $bases; do
  if [ "$(cat "$out/$base/status")" != passed ]; then
    echo "mutants: $base failed on the unmutated tree, so kills under its tests count for nothing"
    base_failed=1
  fi
done
for id in $ids; do
  case $(cat "$out/$id/status" 2>/dev/null) in
    killed) killed=$((killed + 1)) ;;
    waived)
      echo "mutants: $id waived, not simulated: $(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers")"
      waived=$((waived + 1))
      ;;
    survived)
      echo "mutants: $id survived"
      survived=$((survived + 1))
      ;;
    "line gone") gone=$((gone + 1)) ;;
    *)
      echo "mutants: $id $(cat "$out/$id/status" 2> /dev/null || echo 'has no status')"
      not_built=$((not_built + 1))
      ;;
  esac
done
[ $gone -eq 0 ] || echo "mutants: $gone rows whose line is gone"
echo "$killed killed, $survived survived, $waived waived, $not_built not built or without a verdict"
[ $survived -eq 0 ] && [ $not_built -eq 0 ] && [ $gone -eq 0 ] && [ $base_failed -eq 0 ]
