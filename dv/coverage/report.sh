#!/usr/bin/env bash
# Coverage report
# Usage: report.sh OUT_DIR DATA_FILES...

set -uo pipefail
out=$1
shift
exclusions=dv/coverage/bn_cov.vlt
points=dv/coverage/bn_cov.sv
target=90
failures=()

# Check that every exclusion has its reason, and that a line range still starts with its match text
echo "coverage: checking the exclusions of $exclusions"
root=$(verilator --getenv VERILATOR_ROOT)
reason=0
expected=
number=0
count=0
while IFS= read -r text; do
  number=$((number + 1))
  case $text in
    '`verilator_config') ;;
    '// match:'*) expected=${text#// match: } ;;
    //*) reason=1 ;;
    '') reason=0 expected= ;;
    coverage_off*)
      count=$((count + 1))
      [ $reason -eq 1 ] || failures+=("$exclusions:$number has no reason")
      if [[ $text =~ ^coverage_off\ -file\ \"\*([^\"]+)\"\ -lines\ ([0-9]+)(-[0-9]+)?$ ]]; then
        source=${BASH_REMATCH[1]}
        first=${BASH_REMATCH[2]}
        if [ -z "$expected" ]; then
          failures+=("$exclusions:$number has no match text")
        elif ! sed -n "${first}p" "$source" 2> /dev/null | grep -qF -- "$expected"; then
          failures+=("$exclusions:$number: $source line $first no longer reads '$expected'")
        fi
      elif [[ $text =~ ^coverage_off\ -file\ \"\*([^\"]+)\"$ ]]; then
        source=${BASH_REMATCH[1]}
        compgen -G "$source" > /dev/null || compgen -G "$root/include/$source" > /dev/null \
          || failures+=("$exclusions:$number: no file matches $source")
      else
        failures+=("$exclusions:$number: unparsed exclusion")
      fi
      expected= ;;
    *) failures+=("$exclusions:$number: unparsed line") ;;
  esac
done < "$exclusions"
echo "coverage: $count exclusions read"

# Merge the runs and take the totals of verilator_coverage
echo "coverage: merging $# data files"
verilator_coverage --write "$out/merged.dat" "$@" || failures+=("verilator_coverage could not merge the data")
verilator_coverage --report summary "$out/merged.dat" | tee "$out/summary.txt"
for kind in line branch user; do
  figure=$(sed -nE "s/^ *$kind *: *[0-9.]+% *\( *([0-9]+)\/ *([0-9]+)\).*/\1 \2/p" "$out/summary.txt")
  if [ -z "$figure" ] || [ "${figure#* }" -eq 0 ]; then
    failures+=("no $kind total in the summary")
    continue
  fi
  read -r hit total <<<"$figure"
  if [ $kind != user ] && [ $((100 * hit)) -lt $((target * total)) ]; then
    failures+=("$kind coverage $hit of $total is under $target%")
  fi
  printf 'coverage: %-6s %s of %s points\n' $kind "$hit" "$total"
done

# Annotate the design for review
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > "$out/annotate.log"

# Annotate the cover points alone. A line marked % was hit in no build, ~ in some.
rm -rf "$out/user"
verilator_coverage --filter-type user --write "$out/user.dat" "$out/merged.dat"
verilator_coverage --annotate "$out/user" --annotate-min 1 "$out/user.dat" | tee "$out/user.log"
annotated=$out/user/$(basename "$points")
if [ ! -f "$annotated" ]; then
  failures+=("no annotation of $points")
else
  printf '\n%-30s %10s\n' "cover point" "hits"
  while IFS=$'\t' read -r name mark hits; do
    case $mark in
      all) printf '%-30s %10d\n' "$name" "$((10#$hits))" ;;
      some) printf '%-30s %10d ~\n' "$name" "$((10#$hits))" ;;
      none) printf '%-30s %10s\n' "$name" "never hit"; failures+=("cover point $name never hit") ;;
      *) printf '%-30s %10s\n' "$name" "missing"; failures+=("cover point $name not in the data") ;;
    esac
  done < <(awk -v OFS='\t' '
    /^[ \t]*c_[A-Za-z0-9_]+[ \t]*:[ \t]*$/ { if (name != "") print name, "missing", 0; name = $1; sub(/:$/, "", name); next }
    name != "" && /^[ ~%][0-9]+ / {
      mark = substr($0, 1, 1)
      print name, (mark == " " ? "all" : mark == "~" ? "some" : "none"), substr($0, 2, index(substr($0, 2), " ") - 1)
      name = ""
    }
    END { if (name != "") print name, "missing", 0 }' "$annotated")
  names=$(grep -cE '^[[:space:]]*c_[A-Za-z0-9_]+[[:space:]]*:[[:space:]]*$' "$points")
  [ "$names" -gt 0 ] || failures+=("no cover points in $points")
  echo "coverage: $names cover points in $points, a ~ after the hits marks a build that missed it"
fi

echo
for failure in "${failures[@]}"; do
  echo "coverage: FAILED $failure"
done
[ ${#failures[@]} -eq 0 ] || exit 1
echo "coverage: PASSED, line and branch at least $target%, every cover point hit"
