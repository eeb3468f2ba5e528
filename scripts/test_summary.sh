#!/usr/bin/env bash
# Prints one line per run and the closing count.
# usage: test_summary.sh KNOWN_ISSUES_FILE RESULT_FILE...
# A failing run of a test listed in the known-issues file counts as known; a
# passing one counts as a failure, so the list is kept current.
set -u

known_file=$1
shift

declare -A known=()
bad_list=0
if [ -f "$known_file" ]; then
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    [ -z "${line// /}" ] && continue
    read -r name reason <<<"$line"
    if [ -z "${reason:-}" ]; then
      echo "test: $known_file: '$name' has no reason"
      bad_list=1
      continue
    fi
    known[$name]=$reason
  done <"$known_file"
fi

passed=0
failed=0
known_count=0
for result in "$@"; do
  run=${result%/result}
  if [ ! -s "$result" ]; then
    echo "FAIL    $run: no result written"
    failed=$((failed + 1))
    continue
  fi
  read -r status name seed seconds reason <"$result"
  log=$(dirname "$result")/log
  if [ "$status" = PASS ] && [ -z "${known[$name]+set}" ]; then
    printf 'PASS    %s seed %s (%s s)\n' "$name" "$seed" "$seconds"
    passed=$((passed + 1))
  elif [ "$status" = PASS ]; then
    printf 'FAIL    %s seed %s: unexpected pass, listed in %s\n' "$name" "$seed" "$known_file"
    failed=$((failed + 1))
  elif [ -n "${known[$name]+set}" ]; then
    printf 'KNOWN   %s seed %s: %s (%s; %s)\n' "$name" "$seed" "$reason" "${known[$name]}" "$log"
    known_count=$((known_count + 1))
  else
    printf 'FAIL    %s seed %s: %s (%s)\n' "$name" "$seed" "$reason" "$log"
    failed=$((failed + 1))
  fi
done

closing="test: $passed passed, $failed failed"
if [ "$known_count" -ne 0 ]; then
  closing="$closing, $known_count known"
fi
echo "$closing"

if [ "$failed" -ne 0 ] || [ "$bad_list" -ne 0 ] || [ $((passed + failed + known_count)) -eq 0 ]; then
  exit 1
fi
