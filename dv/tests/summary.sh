#!/usr/bin/env bash
# Sum the verdicts of the top-level simulations
# Usage: summary.sh KNOWN_ISSUES RESULT_FILES...

set -u
known_file=$1
shift

# Read the names of the known issues
declare -A known
while read -r name reason; do
  case "$name" in '' | \#*) continue ;; esac
  known[$name]=$reason
done < "$known_file"

passed=0
failed=0
known_failed=()
fixed=()
for file in "$@"; do
  if [ ! -f "$file" ]; then
    echo "FAILED $file (no result)"
    failed=$((failed + 1))
    continue
  fi
  run=$(basename "$file" .result)
  while read -r verdict config test rest; do
    key=
    for name in "$test" "$config/$test" "$config/$run/$test"; do
      [ -n "${known[$name]+x}" ] && key=$name
    done
    case "$verdict" in
      PASSED)
        if [ -n "$key" ]; then fixed+=("$key"); else passed=$((passed + 1)); fi ;;
      FAILED)
        if [ -n "$key" ]; then
          known_failed+=("$key")
        else
          echo "FAILED $config $test $rest"
          failed=$((failed + 1))
        fi ;;
      *)
        echo "$verdict $config $test $rest"
        failed=$((failed + 1)) ;;
    esac
  done < "$file"
done

# Report the known issues apart from the count
if [ ${#known_failed[@]} -gt 0 ]; then
  echo "known issues still failing: ${known_failed[*]}"
fi
if [ ${#fixed[@]} -gt 0 ]; then
  echo "known issues now passing, remove them from $known_file: ${fixed[*]}"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
