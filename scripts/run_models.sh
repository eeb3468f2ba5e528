#!/usr/bin/env bash
# Checks each Murphi model with rumur under a wall-clock limit.
# usage: run_models.sh BUILD_DIR LIMIT_SECONDS MODEL...
set -u

build=$1
limit=$2
shift 2

if [ "$#" -eq 0 ]; then
  echo "model: no Murphi models found"
  exit 1
fi

mkdir -p "$build"
failed=0
for model in "$@"; do
  name=$(basename "$model" .m)
  log=$build/$name.log
  if ! rumur --deadlock-detection off --output "$build/$name.c" "$model" >"$log" 2>&1; then
    echo "FAIL    $model: rumur could not translate it ($log)"
    failed=$((failed + 1))
    continue
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL    $model: checker did not compile ($log)"
    failed=$((failed + 1))
    continue
  fi
  timeout --kill-after=10 "$limit" "$build/$name" >>"$log" 2>&1
  code=$?
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    echo "FAIL    $model: timed out after $limit s ($log)"
    failed=$((failed + 1))
  elif [ "$code" -ne 0 ]; then
    echo "FAIL    $model: exit code $code ($log)"
    failed=$((failed + 1))
  elif ! grep -q 'No error found' "$log"; then
    echo "FAIL    $model: no verdict in the checker's output ($log)"
    failed=$((failed + 1))
  else
    echo "PASS    $model: $(grep -A2 'State Space Explored' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')"
  fi
done

echo "model: $(($# - failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
