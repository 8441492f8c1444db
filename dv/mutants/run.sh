#!/bin/bash
# Mutant run
#
# Usage: dv/mutants/run.sh [id]
# Without an id, every row of dv/mutants/mutants.tsv runs, side by side with
# the unmutated tree against the same tests. Each run works in its own copy
# under build/mutants and never writes to rtl/ or dv/.

set -u
self=$(realpath "$0")
cd "$(dirname "$self")/../.."
unset MAKEFLAGS MFLAGS MAKELEVEL
table=dv/mutants/mutants.tsv
out=${MUTANT_BUILD:-build/mutants}
limit=${MUTANT_LIMIT:-1500}
jobs=${MUTANT_JOBS:-$(nproc)}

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

# Run tests of one build in a copy, and print passed, failed, not built or timed out.
# A check that failed before the wall-clock limit still counts as failed.
run_tests() {
  local dir=$1 config=$2 targets=() test rc
  shift 2
  if [ "$config" = npt ]; then
    timeout "$limit" make -C "$dir" -f dv/unit/npt/npt.mk BUILD=build test-npt > "$dir/test.log" 2>&1
    rc=$?
    if ! grep -q '^test-npt: running' "$dir/test.log"; then
      if [ $rc -eq 124 ]; then echo "timed out"; else echo "not built"; fi
    elif grep -qE '^FAIL|stopped early' "$dir/test.log"; then echo failed
    elif [ $rc -eq 124 ]; then echo "timed out"
    elif [ $rc -eq 0 ]; then echo passed
    else echo failed; fi
    return
  fi

  for test in "$@"; do
    targets+=("build/dv/$config/${test#*/}.result")
  done
  timeout "$limit" make -C "$dir" BUILD=build "${targets[@]}" > "$dir/test.log" 2>&1
  rc=$?
  if [ ! -x "$dir/build/dv/$config/Vbn_tb_top" ]; then
    if [ $rc -eq 124 ]; then echo "timed out"; else echo "not built"; fi
  elif (cd "$dir" && cat "${targets[@]}" 2>/dev/null) | grep -q '^FAILED'; then echo failed
  elif [ $rc -eq 124 ]; then echo "timed out"
  elif (cd "$dir" && cat "${targets[@]}" 2>/dev/null) | grep -q '^PASSED'; then echo passed
  else echo failed; fi
}

config_of() {
  if [ "$1" = test-npt ]; then echo npt; else echo "${1%/*}"; fi
}

# Run one row, or the unmutated tree against every test of one build (base-<config>)
run_one() {
  local id=$1 dir=$out/$1 file line kind old new test text status start=$SECONDS
  rm -rf "$dir"
  cp -r "$out/tree" "$dir"

  if [[ $id == base-* ]]; then
    local config=${id#base-}
    status=$(run_tests "$dir" "$config" $(awk -F'\t' -v config="$config" '
      !/^#/ { c = ($7 == "test-npt") ? "npt" : $7; sub(/\/.*/, "", c); if (c == config) print $7 }' "$table" | sort -u))
    echo "$status" > "$dir/status"
    echo "mutants: $id unmutated $status ($((SECONDS - start)) s)"
    return
  fi

  IFS=$'\t' read -r _ file line kind old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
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
  else
    NEW=$new awk -v line="$line" 'NR == line { match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
      "$out/tree/$file" > "$dir/$file"
    case $(run_tests "$dir" "$(config_of "$test")" "$test") in
      failed) status=killed ;;
      passed) status=survived ;;
      "timed out") status="survived (wall-clock limit)" ;;
      *) status="not built" ;;
    esac
  fi
  echo "$status" > "$dir/status"
  echo "mutants: $id $file:$line $test $status ($((SECONDS - start)) s)"
}

if [ $# -gt 0 ]; then
  [ -n "${MUTANT_WORKER:-}" ] || snapshot
  run_one "$1"
  [ "$(cat "$out/$1/status" 2>/dev/null)" = killed ] || [ "$(cat "$out/$1/status" 2>/dev/null)" = passed ]
  exit
fi

# Run the unmutated builds first in the queue, then every row whose test matches MUTANT_TESTS
mkdir -p "$out"
snapshot
select=${MUTANT_TESTS:-.}
ids=$(awk -F'\t' -v select="$select" '!/^#/ && $7 ~ select { print $1 }' "$table")
bases=$(awk -F'\t' -v select="$select" '!/^#/ && $7 ~ select { c = ($7 == "test-npt") ? "npt" : $7; sub(/\/.*/, "", c); print "base-" c }' "$table" | sort -u)
echo "mutants: $(echo $ids | wc -w) rows and $(echo $bases | wc -w) unmutated builds, $jobs at a time, limit $limit s each"
printf '%s\n' $bases $ids | MUTANT_WORKER=1 xargs -P "$jobs" -I{} "$self" {}

# Sum up
killed=0 survived=0 waived=0 not_built=0 gone=0 base_failed=0
for base in $bases; do
  if [ "$(cat "$out/$base/status")" != passed ]; then
    echo "mutants: $base failed on the unmutated tree, so kills under its tests count for nothing"
    base_failed=1
  fi
done
waivers=dv/mutants/waivers.tsv
for id in $ids; do
  case $(cat "$out/$id/status" 2>/dev/null) in
    killed) killed=$((killed + 1)) ;;
    survived*)
      if awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
        echo "mutants: $id survived, waived: $(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers")"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    "line gone") gone=$((gone + 1)) ;;
    *) not_built=$((not_built + 1)) ;;
  esac
done
[ $gone -eq 0 ] || echo "mutants: $gone rows whose line is gone"
echo "$killed killed, $survived survived, $waived waived, $not_built not built"
[ $survived -eq 0 ] && [ $not_built -eq 0 ] && [ $gone -eq 0 ] && [ $base_failed -eq 0 ]
