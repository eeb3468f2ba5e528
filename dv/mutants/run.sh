#!/usr/bin/env bash
# apply each mutant of the table to a copy of the tree and run its tests
# usage: run.sh [ID...]   (default: every row)
# MUTANT_JOBS sets how many mutants run at once (default half the cores,
# because every mutant runs two simulator jobs)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=$root/build/mutants
mkdir -p "$work"

[ -s "$table" ] || { echo "mutants: no table"; exit 1; }

jobs=${MUTANT_JOBS:-$(($(nproc) / 2))}
[ "$jobs" -ge 1 ] || jobs=1

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(grep '^M' "$table" | cut -f1)
fi
for id in "${ids[@]}"; do
  grep -qP "^$id\t" "$table" || { echo "mutants: no row $id"; exit 1; }
done

# The equivalence proofs are the longest jobs of the step and run on one core
# each, so they all start now, beside the baseline and the other rows. A row
# that survives its tests waits for its own proof, and the proof of a row that
# was decided otherwise is stopped once every row is done.
proof_pids=()
for id in "${ids[@]}"; do
  if [ -f "$root/dv/mutants/proofs/$id.sby" ]; then
    rm -rf "$work/proof_$id" "$work/proof_$id".{log,rc,pid}
    (
      cd "$root/dv/mutants/proofs" || exit 1
      timeout 2400 sby -f "$id.sby" -d "$work/proof_$id" >"$work/proof_$id.log" 2>&1 &
      echo $! >"$work/proof_$id.pid"
      wait $!
      echo $? >"$work/proof_$id.rc"
    ) &
    proof_pids+=("$!")
  fi
done

# rows with a proof go last, so that their wait for the proof holds no job
# slot while other rows are still queued
mapfile -t ids < <(for id in "${ids[@]}"; do [ -f "$root/dv/mutants/proofs/$id.sby" ] || echo "$id"; done
  for id in "${ids[@]}"; do [ -f "$root/dv/mutants/proofs/$id.sby" ] && echo "$id"; done)

# compare lines with leading space dropped and runs of spaces collapsed, so
# that reformatting does not lose a row
squeeze() { printf '%s' "$1" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]\+/ /g'; }

copy_tree() {
  rm -rf "$1" && mkdir -p "$1"
  cp -r "$root"/{Makefile,rtl,dv,scripts,tools,lint} "$1"/
}

# baseline: every test named by the selected rows runs once on the unmutated
# tree, and a row whose tests fail there is not run, because its failure
# would say nothing about the fault
baseline=$work/baseline
copy_tree "$baseline"
mapfile -t base_tests < <(for id in "${ids[@]}"; do grep -P "^$id\t" "$table" | cut -f8 | tr ' ' '\n'; done \
  | grep . | sort -u)
echo "mutants: baseline of ${#base_tests[@]} tests, $jobs mutants at a time"
(cd "$baseline" && make --no-print-directory test T="${base_tests[*]}" KNOWN_ISSUES=/dev/null \
  NPROC=$((jobs * 2))) >"$work/baseline.log" 2>&1
: >"$work/baseline_failed"
for test_name in "${base_tests[@]}"; do
  results=("$baseline"/build/test/"$test_name"/*/result)
  if [ ! -s "${results[0]}" ] || grep -qv '^PASS ' "${results[@]}"; then
    echo "$test_name" >>"$work/baseline_failed"
    echo "mutants: $test_name fails on the unmutated tree"
  fi
done

run_one() {
  local id=$1 row unit file line old new test_name copy current indent module moved name status failed_log
  row=$(grep -P "^$id\t" "$table")
  IFS=$'\t' read -r _ unit _ file line old new test_name <<<"$row"
  for name in $test_name; do
    if grep -qxF "$name" "$work/baseline_failed"; then
      echo "$id $unit baseline-fails $file:$line"
      return
    fi
  done
  copy=$work/$id
  copy_tree "$copy"
  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$(squeeze "$current")" != "$(squeeze "$old")" ]; then
    # the line may have moved: take the one line that still holds the text
    moved=$(OLD_TEXT="$(squeeze "$old")" perl -ne 'chomp; s/^\s+//; s/\s+/ /g; print "$.\n" if $_ eq $ENV{OLD_TEXT}' "$copy/$file")
    if [ "$(printf '%s\n' "$moved" | grep -c .)" -ne 1 ]; then
      echo "$id $unit line-gone $file:$line"
      return
    fi
    line=$moved
    current=$(sed -n "${line}p" "$copy/$file")
  fi
  indent=$(printf '%s' "$current" | sed 's/[^[:space:]].*//')
  NEW_LINE="$indent$new" perl -i -pe 'if ($. == '"$line"') { $_ = "$ENV{NEW_LINE}\n" }' "$copy/$file"

  # the copy builds when Verilator can elaborate the mutated module with the
  # design's sources; the testbenches are not elaborated here, because the
  # baseline has shown that they build with the simulator
  module=$(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$copy/$file" | head -n 1)
  if [ -z "$module" ] || ! (cd "$copy" && verilator --lint-only --timing -Wno-fatal -Wno-lint -Wno-style \
      --top-module "$module" -f rtl/aw_ptr.f -f rtl/aw_ptr_models.f) >"$copy/build.log" 2>&1; then
    echo "$id $unit no-build $file:$line"
    return
  fi
  # the tests run in the row's order and the first failure kills the mutant
  status=survived
  for name in $test_name; do
    if ! (cd "$copy" && make --no-print-directory test T="$name" KNOWN_ISSUES=/dev/null NPROC=2) \
        >>"$copy/test.log" 2>&1; then
      status=killed
      break
    fi
  done
  if [ "$status" = survived ]; then
    # a survivor keeps its run folders for the search for a test
    if [ -f "$root/dv/mutants/proofs/$id.sby" ]; then
      while [ ! -f "$work/proof_$id.rc" ]; do
        sleep 5
      done
      cp "$work/proof_$id.log" "$copy/proof.log"
    fi
    if [ -f "$copy/proof.log" ] && [ "$(cat "$work/proof_$id.rc")" = 0 ] && \
        grep -q 'DONE (PASS, rc=0)' "$copy/proof.log"; then
      echo "$id $unit proved-equivalent $file:$line"
    elif grep -qP "^$id\t" "$waivers" 2>/dev/null; then
      echo "$id $unit waived $file:$line"
    else
      echo "$id $unit survived $file:$line"
    fi
  else
    # only a failure that the testbench reports kills: a wall-clock time-out or a run
    # without a failure line of the testbench or its checkers is no kill
    fail_line=$(grep -m 1 '^FAIL ' "$copy/test.log")
    failed_log=$(printf '%s\n' "$fail_line" | sed -n 's/^FAIL .*(\(build\/test\/[^)]*\/log\))$/\1/p')
    if printf '%s\n' "$fail_line" | grep -q 'timed out'; then
      echo "$id $unit timed-out $file:$line"
    elif [ -z "$failed_log" ] || ! grep -qE '^(FATAL|ERROR): |TEST FAILED' "$copy/$failed_log"; then
      echo "$id $unit no-kill $file:$line"
    else
      echo "$id $unit killed $file:$line"
      # keep the end of the first failing run's log, which shows how the fault was caught
      tail -n 20 "$copy/$failed_log" >"$copy/kill.log"
      rm -rf "$copy/build"
    fi
  fi
}

export -f run_one squeeze copy_tree
export table waivers work root
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort | tee "$work/summary"

# proofs that no row waited for
for id in "${ids[@]}"; do
  if [ -f "$work/proof_$id.pid" ] && [ ! -f "$work/proof_$id.rc" ]; then
    kill "$(cat "$work/proof_$id.pid")" 2>/dev/null
  fi
done
wait "${proof_pids[@]}" 2>/dev/null

killed=$(grep -c ' killed ' "$work/summary")
survived=$(grep -c ' survived ' "$work/summary")
waived=$(grep -c ' waived ' "$work/summary")
proved=$(grep -c ' proved-equivalent ' "$work/summary")
broken=$(grep -cE ' (no-build|line-gone|baseline-fails|timed-out|no-kill) ' "$work/summary")
missing=$((${#ids[@]} - $(grep -c . "$work/summary")))
echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $waived waived," \
  "$((broken + missing)) not run"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$missing" -eq 0 ] && [ "$killed" -gt 0 ]