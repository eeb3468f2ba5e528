#!/usr/bin/env bash
set -u

work_dir=$1
limit=$2
jobs=$3
shift 3

if [ $# -eq 0 ]; then
  echo "formal: no proofs found"
  exit 1
fi

if ! command -v sby >/dev/null; then
  echo "formal: sby not found"
  exit 1
fi

mkdir -p "$work_dir"

run_one() {
  local sby_file=$1
  local name
  name=$(basename "$sby_file" .sby)
  local dir=$work_dir/$name
  local start
  start=$(date +%s)
  rm -rf "$dir"
  timeout --kill-after=10 "$limit" sby -f -d "$dir" "$sby_file" >"$work_dir/$name.log" 2>&1
  local rc=$?
  local seconds=$(($(date +%s) - start))
  local status=ERROR
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    status=TIMEOUT
  elif [ -f "$dir/status" ]; then
    status=$(awk '{print $1; exit}' "$dir/status")
  fi
  [ -n "$status" ] || status=ERROR
  echo "$name $status $seconds" >"$work_dir/$name.result"
}

# proofs in parallel, a few at a time
running=0
for sby_file in "$@"; do
  run_one "$sby_file" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# a proof named in the known-issues list must end in FAIL: it is then
# reported as known, and a pass or a run that did not decide fails the target
known_list=${KNOWN_ISSUES:-/dev/null}
is_known() { [ -f "$known_list" ] && awk '{print $1}' "$known_list" | grep -qxF "$1"; }

passed=0
failed=0
known=0
for sby_file in "$@"; do
  name=$(basename "$sby_file" .sby)
  result=$work_dir/$name.result
  if [ -f "$result" ]; then
    read -r _ status seconds <"$result"
  else
    status=ERROR
    seconds=0
  fi
  if is_known "$name"; then
    if [ "$status" = FAIL ]; then
      known=$((known + 1))
      status="FAIL(known)"
    else
      failed=$((failed + 1))
      status="$status(listed)"
    fi
  elif [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf 'formal: %-24s %-12s %5s s  (%s)\n' "$name" "$status" "$seconds" "$work_dir/$name.log"
done

echo "formal: $passed passed, $failed failed, $known known"
[ $failed -eq 0 ]
