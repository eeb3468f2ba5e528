#!/usr/bin/env bash
# Runs one test command under a wall-clock limit and writes its result file.
# usage: run_test.sh RESULT_FILE LIMIT_SECONDS NAME SEED -- COMMAND...
# The run passes only if the command exits 0 and its log holds the line
# "TEST PASSED". A time-out is a failure.
set -u

result=$1
limit=$2
name=$3
seed=$4
shift 5

dir=$(dirname "$result")
log=$dir/log
mkdir -p "$dir"
rm -f "$result"

start=$(date +%s%N)
timeout --kill-after=10 "$limit" "$@" >"$log" 2>&1
code=$?
elapsed=$(( ($(date +%s%N) - start) / 1000000 ))
seconds=$(printf '%d.%01d' $((elapsed / 1000)) $(((elapsed % 1000) / 100)))

if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
  status=FAIL
  reason="timed out after ${limit} s"
elif [ "$code" -ne 0 ]; then
  status=FAIL
  reason="exit code $code"
elif ! grep -qx 'TEST PASSED' "$log"; then
  status=FAIL
  reason="no TEST PASSED line"
else
  status=PASS
  reason=""
fi

printf '%s %s %s %s %s\n' "$status" "$name" "$seed" "$seconds" "$reason" >"$result"
