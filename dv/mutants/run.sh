#!/usr/bin/env bash
# apply each mutant of the table to a copy of the tree and run its test
# usage: run.sh [ID...]   (default: every row)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=$root/build/mutants
mkdir -p "$work"

[ -s "$table" ] || { echo "mutants: no table"; exit 1; }

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(grep '^M' "$table" | cut -f1)
fi

# compare lines with leading space dropped and runs of spaces collapsed, so
# that reformatting does not lose a row
squeeze() { printf '%s' "$1" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]\+/ /g'; }

run_one() {
  local id=$1 row unit file line old new test_name copy current indent
  row=$(grep -P "^$id\t" "$table")
  IFS=$'\t' read -r _ unit _ file line old new test_name <<<"$row"
  copy=$work/$id
  rm -rf "$copy" "$work/proof_$id" && mkdir -p "$copy"
  cp -r "$root"/{Makefile,rtl,dv,scripts,tools,lint} "$copy"/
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
  # the copy builds when Verilator can elaborate the first test's testbench
  first_test=${test_name%% *}
  list=$(cd "$copy" && make -pq 2>/dev/null | sed -n "s/^${first_test}_F := //p" | head -n 1)
  bench=$(cd "$copy" && make -pq 2>/dev/null | sed -n "s/^${first_test}_TOP := //p" | head -n 1)
  if [ -z "$list" ] || [ -z "$bench" ] || ! (cd "$copy" && verilator --lint-only --timing -Wno-fatal \
      -Wno-lint -Wno-style --top-module "$bench" -f "$list") >"$copy/build.log" 2>&1; then
    echo "$id $unit no-build $file:$line"
    return
  fi
  if (cd "$copy" && make --no-print-directory test T="$test_name" KNOWN_ISSUES=/dev/null NPROC=2) \
      >"$copy/test.log" 2>&1; then
    if [ -f "$root/dv/mutants/proofs/$id.sby" ] && (cd "$root/dv/mutants/proofs" && \
        timeout 900 sby -f "$id.sby" -d "$work/proof_$id") >"$copy/proof.log" 2>&1 && \
        grep -q 'DONE (PASS, rc=0)' "$copy/proof.log"; then
      echo "$id $unit proved-equivalent $file:$line"
    elif grep -qP "^$id\t" "$waivers" 2>/dev/null; then
      echo "$id $unit waived $file:$line"
    else
      echo "$id $unit survived $file:$line"
    fi
  else
    echo "$id $unit killed $file:$line"
  fi
}

export -f run_one squeeze
export table waivers work root
printf '%s\n' "${ids[@]}" | xargs -P "$(nproc)" -I{} bash -c 'run_one {}' | sort | tee "$work/summary"

killed=$(grep -c ' killed ' "$work/summary")
survived=$(grep -c ' survived ' "$work/summary")
waived=$(grep -c ' waived ' "$work/summary")
proved=$(grep -c ' proved-equivalent ' "$work/summary")
broken=$(grep -cE ' (no-build|line-gone) ' "$work/summary")
echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $waived waived, $broken not run"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$killed" -gt 0 ]
